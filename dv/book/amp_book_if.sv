// Engine ports as the testbench drives and samples them.
interface amp_book_if (
    input logic clk
);
  import amp_pkg::*;

  logic                          rst_n;
  logic                          ev_valid;
  logic                          ev_ready;
  event_t                        ev;
  logic                          out_valid;
  logic                          out_ready;
  book_out_t                     book_out;
  shadow_write_t                 shadow_wr;
  logic                          shadow_rd_en;
  instr_t                        shadow_rd_instrument;
  logic           [         3:0] shadow_rd_field;
  logic           [        31:0] shadow_rd_data;
  commit_status_e                last_commit_status;
  instr_field_t                  last_commit_instrument;
  bucket_shift_t                 bucket_shift;
  trading_state_e                instr_state            [NumInstruments];
  book_count_t                   count;
  logic           [NumLanes-1:0] cam_used;
  logic                          dir_relocated;
  count_t                        live_orders;
  logic                          sweep_done;
  logic                          core_take;
  seq_t                          core_seq;
endinterface
