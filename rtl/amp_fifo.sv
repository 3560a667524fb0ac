// Show-ahead FIFO in flops with valid and ready on both sides.
module amp_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          Width-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          Width-1:0] out_data,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned Slots = 2 ** PointerWidth;  // slots a pointer can name
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);
  localparam logic [PointerWidth-1:0] PointerStep = PointerWidth'(1);
  localparam logic [CountWidth-1:0] CountFull = CountWidth'(Depth);
  localparam logic [CountWidth-1:0] CountStep = CountWidth'(1);

  logic [       Depth-1:0][Width-1:0] slot_q;
  logic [       Slots-1:0][Width-1:0] slot_view;  // slots past the depth read zero
  logic [PointerWidth-1:0]            write_pointer_q;
  logic [PointerWidth-1:0]            read_pointer_q;
  logic [  CountWidth-1:0]            count_q;
  logic                               push;
  logic                               pop;

  assign in_ready  = count_q != CountFull;
  assign out_valid = count_q != '0;
  assign out_data  = slot_view[read_pointer_q];
  assign count     = count_q;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      slot_q[write_pointer_q] <= in_data;
    end
  end

  // A pointer has room for more slots than a depth that is not a power of two. The read goes
  // through a view padded with zero slots, so that no read can pass the end of the array.
  assign slot_view = (Slots * Width)'(slot_q);

  // POINTERS
  function automatic logic [PointerWidth-1:0] next_slot(logic [PointerWidth-1:0] slot);
    return (slot == LastSlot) ? '0 : slot + PointerStep;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= next_slot(write_pointer_q);
      end
      if (pop) begin
        read_pointer_q <= next_slot(read_pointer_q);
      end
    end
  end

  // COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + CountStep : count_q - CountStep;
    end
  end

endmodule
