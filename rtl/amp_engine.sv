// Event pipeline behind the sequencer: instrument control, match core and the book units.
module amp_engine
  import amp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sequenced events
    input  logic   ev_valid,
    output logic   ev_ready,
    input  event_t ev,

    // reports and market data
    output logic      out_valid,
    input  logic      out_ready,
    output book_out_t out,

    // register side
    input  shadow_write_t                 shadow_wr,
    input  logic                          shadow_rd_en,
    input  instr_t                        shadow_rd_instrument,
    input  logic           [         3:0] shadow_rd_field,
    output logic           [        31:0] shadow_rd_data,
    input  logic                          live_rd_en,
    input  instr_t                        live_rd_instrument,
    input  logic           [         3:0] live_rd_field,
    output logic           [        31:0] live_rd_data,
    output commit_status_e                last_commit_status,
    output instr_field_t                  last_commit_instrument,
    output bucket_shift_t                 bucket_shift,
    output trading_state_e                instr_state           [NumInstruments],
    output book_count_t                   count,
    output logic           [NumLanes-1:0] cam_used,
    output logic                          dir_relocated,
    output count_t                        live_orders,
    output logic                          sweep_done,
    output wheel_status_t                 wheel_status
);

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                                    ctrl_core_vev_valid;
  logic                                    core_ctrl_vev_ready;
  vevent_t                                 ctrl_core_vev;
  logic                                    core_ctrl_book_idle;
  logic                                    core_ctrl_wheel_empty;
  logic                                    ctrl_core_admin_wait;
  ts_t                                     ctrl_core_admin_ts;
  logic               [NumInstruments-1:0] ladder_ctrl_instr_empty;
  event_cfg_t                              ctrl_core_cfg_rd_data;
  logic                                    core_ctrl_cfg_rd_en;
  instr_t                                  core_ctrl_cfg_rd_instrument;
  logic                                    ctrl_core_uncross_wait;
  logic                                    core_ctrl_uncross_done;
  commit_status_e                          core_ctrl_uncross_status;
  logic                                    core_ctrl_uncross_ref_valid;
  price_t                                  core_ctrl_uncross_ref_price;

  logic                                    core_dir_req_valid;
  dir_req_t                                core_dir_req;
  logic                                    dir_core_resp_valid;
  dir_resp_t                               dir_core_resp;
  logic                                    dir_core_hold;
  logic                                    dir_sweep_done;

  logic                                    core_store_rec_en;
  logic                                    core_store_rec_we;
  handle_t                                 core_store_rec_addr;
  order_rec_t                              core_store_rec_wdata;
  order_rec_t                              store_core_rec_rdata;
  logic                                    core_store_qty_en;
  logic                                    core_store_qty_we;
  handle_t                                 core_store_qty_addr;
  order_qty_t                              core_store_qty_wdata;
  order_qty_t                              store_core_qty_rdata;
  logic                                    core_store_lnext_en;
  logic                                    core_store_lnext_we;
  handle_t                                 core_store_lnext_addr;
  handle_ptr_t                             core_store_lnext_wdata;
  handle_ptr_t                             store_core_lnext_rdata;
  logic                                    core_store_lprev_en;
  logic                                    core_store_lprev_we;
  handle_t                                 core_store_lprev_addr;
  handle_ptr_t                             core_store_lprev_wdata;
  handle_ptr_t                             store_core_lprev_rdata;
  logic                                    store_core_alloc_valid;
  handle_t                                 store_core_alloc_handle;
  logic                                    core_store_alloc_take;
  logic                                    core_store_free_valid;
  handle_t                                 core_store_free_handle;
  logic                                    store_core_free_ready;
  logic                                    core_store_sess_valid;
  logic                                    store_core_sess_ready;
  session_req_t                            core_store_sess_req;
  logic                                    store_core_sess_idle;
  logic                                    core_store_open_rd_en;
  gsession_t                               core_store_open_rd_session;
  logic                                    store_core_open_rd_data;
  session_link_t                           store_core_snext_rd_data;
  logic                                    core_store_snext_rd_en;
  handle_t                                 core_store_snext_rd_addr;
  logic                                    core_store_stab_rd_en;
  gsession_t                               core_store_stab_rd_session;
  logic                                    core_store_lane_rd_en;
  lane_word_addr_t                         core_store_lane_rd_addr;
  session_entry_t                          store_core_stab_rd_data;
  lane_word_rd_t                           store_core_lane_rd_data;
  logic                                    store_sweep_done;

  logic                                    core_ladder_ptr_en;
  logic                                    core_ladder_ptr_we;
  level_addr_t                             core_ladder_ptr_addr;
  level_addr_t                             core_ladder_ptr_rd_addr;
  level_ptr_t                              core_ladder_ptr_wdata;
  level_ptr_t                              ladder_core_ptr_rdata;
  logic                                    ladder_core_ptr_rd_occupied;
  logic                                    core_ladder_agg_en;
  logic                                    core_ladder_agg_we;
  level_addr_t                             core_ladder_agg_addr;
  agg_qty_t                                core_ladder_agg_wdata;
  agg_qty_t                                ladder_core_agg_rdata;
  logic                                    core_ladder_mrt_en;
  logic                                    core_ladder_mrt_we;
  level_addr_t                             core_ladder_mrt_addr;
  level_mrt_t                              core_ladder_mrt_wdata;
  level_mrt_t                              ladder_core_mrt_rdata;
  bucket_stamp_t                           core_ladder_mrt_rd_stamp;
  logic               [    MrtBuckets-1:0] core_ladder_mrt_rd_live_mask;
  logic                                    ladder_core_mrt_rd_clear;
  logic                                    core_ladder_occ_valid;
  logic                                    ladder_core_occ_ready;
  occ_req_t                                core_ladder_occ;
  best_t                                   ladder_core_best_bid          [NumInstruments];
  best_t                                   ladder_core_best_ask          [NumInstruments];
  logic               [NumInstruments-1:0] ladder_core_best_busy;
  logic                                    core_ladder_search_valid;
  level_search_req_t                       core_ladder_search_req;
  logic                                    ladder_core_search_resp_valid;
  level_search_resp_t                      ladder_core_search_resp;

  // ---------------------------------------------------------------------------
  // INSTRUMENT CONTROL
  // ---------------------------------------------------------------------------
  amp_instrument_ctrl u_instrument_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ev_valid              (ev_valid),
      .ev_ready              (ev_ready),
      .ev                    (ev),
      .vev_valid             (ctrl_core_vev_valid),
      .vev_ready             (core_ctrl_vev_ready),
      .vev                   (ctrl_core_vev),
      .book_idle             (core_ctrl_book_idle),
      .instr_empty           (ladder_ctrl_instr_empty),
      .wheel_empty           (core_ctrl_wheel_empty),
      .admin_wait            (ctrl_core_admin_wait),
      .admin_ts              (ctrl_core_admin_ts),
      .shadow_wr             (shadow_wr),
      .shadow_rd_en          (shadow_rd_en),
      .shadow_rd_instrument  (shadow_rd_instrument),
      .shadow_rd_field       (shadow_rd_field),
      .shadow_rd_data        (shadow_rd_data),
      .live_rd_en            (live_rd_en),
      .live_rd_instrument    (live_rd_instrument),
      .live_rd_field         (live_rd_field),
      .live_rd_data          (live_rd_data),
      .last_commit_status    (last_commit_status),
      .last_commit_instrument(last_commit_instrument),
      .bucket_shift          (bucket_shift),
      .instr_state           (instr_state),
      .cfg_rd_en             (core_ctrl_cfg_rd_en),
      .cfg_rd_instrument     (core_ctrl_cfg_rd_instrument),
      .cfg_rd_data           (ctrl_core_cfg_rd_data),
      .uncross_wait          (ctrl_core_uncross_wait),
      .uncross_done          (core_ctrl_uncross_done),
      .uncross_status        (core_ctrl_uncross_status),
      .uncross_ref_valid     (core_ctrl_uncross_ref_valid),
      .uncross_ref_price     (core_ctrl_uncross_ref_price)
  );

  // ---------------------------------------------------------------------------
  // MATCH CORE
  // ---------------------------------------------------------------------------
  amp_match_core u_match_core (
      .clk              (clk),
      .rst_n            (rst_n),
      .vev_valid        (ctrl_core_vev_valid),
      .vev_ready        (core_ctrl_vev_ready),
      .vev              (ctrl_core_vev),
      .bucket_shift     (bucket_shift),
      .admin_wait       (ctrl_core_admin_wait),
      .admin_ts         (ctrl_core_admin_ts),
      .uncross_wait     (ctrl_core_uncross_wait),
      .uncross_done     (core_ctrl_uncross_done),
      .uncross_status   (core_ctrl_uncross_status),
      .uncross_ref_valid(core_ctrl_uncross_ref_valid),
      .uncross_ref_price(core_ctrl_uncross_ref_price),
      .dir_req_valid    (core_dir_req_valid),
      .dir_req          (core_dir_req),
      .dir_resp_valid   (dir_core_resp_valid),
      .dir_resp         (dir_core_resp),
      .dir_hold         (dir_core_hold),
      .rec_en           (core_store_rec_en),
      .rec_we           (core_store_rec_we),
      .rec_addr         (core_store_rec_addr),
      .rec_wdata        (core_store_rec_wdata),
      .rec_rdata        (store_core_rec_rdata),
      .qty_en           (core_store_qty_en),
      .qty_we           (core_store_qty_we),
      .qty_addr         (core_store_qty_addr),
      .qty_wdata        (core_store_qty_wdata),
      .qty_rdata        (store_core_qty_rdata),
      .lnext_en         (core_store_lnext_en),
      .lnext_we         (core_store_lnext_we),
      .lnext_addr       (core_store_lnext_addr),
      .lnext_wdata      (core_store_lnext_wdata),
      .lnext_rdata      (store_core_lnext_rdata),
      .lprev_en         (core_store_lprev_en),
      .lprev_we         (core_store_lprev_we),
      .lprev_addr       (core_store_lprev_addr),
      .lprev_wdata      (core_store_lprev_wdata),
      .lprev_rdata      (store_core_lprev_rdata),
      .alloc_valid      (store_core_alloc_valid),
      .alloc_handle     (store_core_alloc_handle),
      .alloc_take       (core_store_alloc_take),
      .free_valid       (core_store_free_valid),
      .free_handle      (core_store_free_handle),
      .free_ready       (store_core_free_ready),
      .sess_valid       (core_store_sess_valid),
      .sess_ready       (store_core_sess_ready),
      .sess_req         (core_store_sess_req),
      .sess_idle        (store_core_sess_idle),
      .open_rd_en       (core_store_open_rd_en),
      .open_rd_session  (core_store_open_rd_session),
      .open_rd_data     (store_core_open_rd_data),
      .stab_rd_en       (core_store_stab_rd_en),
      .stab_rd_session  (core_store_stab_rd_session),
      .stab_rd_data     (store_core_stab_rd_data),
      .snext_rd_en      (core_store_snext_rd_en),
      .snext_rd_addr    (core_store_snext_rd_addr),
      .snext_rd_data    (store_core_snext_rd_data),
      .lane_rd_en       (core_store_lane_rd_en),
      .lane_rd_addr     (core_store_lane_rd_addr),
      .lane_rd_data     (store_core_lane_rd_data),
      .ptr_en           (core_ladder_ptr_en),
      .ptr_we           (core_ladder_ptr_we),
      .ptr_addr         (core_ladder_ptr_addr),
      .ptr_rd_addr      (core_ladder_ptr_rd_addr),
      .ptr_wdata        (core_ladder_ptr_wdata),
      .ptr_rdata        (ladder_core_ptr_rdata),
      .ptr_rd_occupied  (ladder_core_ptr_rd_occupied),
      .agg_en           (core_ladder_agg_en),
      .agg_we           (core_ladder_agg_we),
      .agg_addr         (core_ladder_agg_addr),
      .agg_wdata        (core_ladder_agg_wdata),
      .agg_rdata        (ladder_core_agg_rdata),
      .mrt_en           (core_ladder_mrt_en),
      .mrt_we           (core_ladder_mrt_we),
      .mrt_addr         (core_ladder_mrt_addr),
      .mrt_wdata        (core_ladder_mrt_wdata),
      .mrt_rdata        (ladder_core_mrt_rdata),
      .mrt_rd_stamp     (core_ladder_mrt_rd_stamp),
      .mrt_rd_live_mask (core_ladder_mrt_rd_live_mask),
      .mrt_rd_clear     (ladder_core_mrt_rd_clear),
      .occ_valid        (core_ladder_occ_valid),
      .occ_ready        (ladder_core_occ_ready),
      .occ              (core_ladder_occ),
      .best_bid         (ladder_core_best_bid),
      .best_ask         (ladder_core_best_ask),
      .best_busy        (ladder_core_best_busy),
      .search_valid     (core_ladder_search_valid),
      .search_req       (core_ladder_search_req),
      .search_resp_valid(ladder_core_search_resp_valid),
      .search_resp      (ladder_core_search_resp),
      .out_valid        (out_valid),
      .out_ready        (out_ready),
      .out              (out),
      .cfg_rd_en        (core_ctrl_cfg_rd_en),
      .cfg_rd_instrument(core_ctrl_cfg_rd_instrument),
      .cfg_rd_data      (ctrl_core_cfg_rd_data),
      .book_idle        (core_ctrl_book_idle),
      .count            (count),
      .wheel_empty      (core_ctrl_wheel_empty),
      .wheel_status     (wheel_status)
  );

  // ---------------------------------------------------------------------------
  // BOOK UNITS
  // ---------------------------------------------------------------------------
  amp_order_directory u_order_directory (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_done(dir_sweep_done),
      .req_valid (core_dir_req_valid),
      .req       (core_dir_req),
      .resp_valid(dir_core_resp_valid),
      .resp      (dir_core_resp),
      .hold      (dir_core_hold),
      .relocated (dir_relocated),
      .cam_used  (cam_used)
  );

  amp_order_store u_order_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .sweep_done     (store_sweep_done),
      .rec_en         (core_store_rec_en),
      .rec_we         (core_store_rec_we),
      .rec_addr       (core_store_rec_addr),
      .rec_wdata      (core_store_rec_wdata),
      .rec_rdata      (store_core_rec_rdata),
      .qty_en         (core_store_qty_en),
      .qty_we         (core_store_qty_we),
      .qty_addr       (core_store_qty_addr),
      .qty_wdata      (core_store_qty_wdata),
      .qty_rdata      (store_core_qty_rdata),
      .lnext_en       (core_store_lnext_en),
      .lnext_we       (core_store_lnext_we),
      .lnext_addr     (core_store_lnext_addr),
      .lnext_wdata    (core_store_lnext_wdata),
      .lnext_rdata    (store_core_lnext_rdata),
      .lprev_en       (core_store_lprev_en),
      .lprev_we       (core_store_lprev_we),
      .lprev_addr     (core_store_lprev_addr),
      .lprev_wdata    (core_store_lprev_wdata),
      .lprev_rdata    (store_core_lprev_rdata),
      .alloc_valid    (store_core_alloc_valid),
      .alloc_handle   (store_core_alloc_handle),
      .alloc_take     (core_store_alloc_take),
      .free_valid     (core_store_free_valid),
      .free_handle    (core_store_free_handle),
      .free_ready     (store_core_free_ready),
      .sess_valid     (core_store_sess_valid),
      .sess_ready     (store_core_sess_ready),
      .sess_req       (core_store_sess_req),
      .sess_idle      (store_core_sess_idle),
      .open_rd_en     (core_store_open_rd_en),
      .open_rd_session(core_store_open_rd_session),
      .open_rd_data   (store_core_open_rd_data),
      .snext_rd_en    (core_store_snext_rd_en),
      .snext_rd_addr  (core_store_snext_rd_addr),
      .snext_rd_data  (store_core_snext_rd_data),
      .stab_rd_en     (core_store_stab_rd_en),
      .stab_rd_session(core_store_stab_rd_session),
      .stab_rd_data   (store_core_stab_rd_data),
      .lane_rd_en     (core_store_lane_rd_en),
      .lane_rd_addr   (core_store_lane_rd_addr),
      .lane_rd_data   (store_core_lane_rd_data),
      .live_orders    (live_orders)
  );

  amp_price_ladder u_price_ladder (
      .clk              (clk),
      .rst_n            (rst_n),
      .ptr_en           (core_ladder_ptr_en),
      .ptr_we           (core_ladder_ptr_we),
      .ptr_addr         (core_ladder_ptr_addr),
      .ptr_rd_addr      (core_ladder_ptr_rd_addr),
      .ptr_wdata        (core_ladder_ptr_wdata),
      .ptr_rdata        (ladder_core_ptr_rdata),
      .ptr_rd_occupied  (ladder_core_ptr_rd_occupied),
      .agg_en           (core_ladder_agg_en),
      .agg_we           (core_ladder_agg_we),
      .agg_addr         (core_ladder_agg_addr),
      .agg_wdata        (core_ladder_agg_wdata),
      .agg_rdata        (ladder_core_agg_rdata),
      .mrt_en           (core_ladder_mrt_en),
      .mrt_we           (core_ladder_mrt_we),
      .mrt_addr         (core_ladder_mrt_addr),
      .mrt_wdata        (core_ladder_mrt_wdata),
      .mrt_rdata        (ladder_core_mrt_rdata),
      .mrt_rd_stamp     (core_ladder_mrt_rd_stamp),
      .mrt_rd_live_mask (core_ladder_mrt_rd_live_mask),
      .mrt_rd_clear     (ladder_core_mrt_rd_clear),
      .occ_valid        (core_ladder_occ_valid),
      .occ_ready        (ladder_core_occ_ready),
      .occ              (core_ladder_occ),
      .best_bid         (ladder_core_best_bid),
      .best_ask         (ladder_core_best_ask),
      .best_busy        (ladder_core_best_busy),
      .search_valid     (core_ladder_search_valid),
      .search_req       (core_ladder_search_req),
      .search_resp_valid(ladder_core_search_resp_valid),
      .search_resp      (ladder_core_search_resp),
      .instr_empty      (ladder_ctrl_instr_empty)
  );

  assign sweep_done = dir_sweep_done && store_sweep_done;


endmodule
