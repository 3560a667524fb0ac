// Match core: issue, book stages, fill loop and the port schedule of the book RAMs.
module amp_match_core
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          vev_valid,
    output logic          vev_ready,
    input  vevent_t       vev,
    input  bucket_shift_t bucket_shift,
    input  logic          admin_wait,    // admin command at the quiet point, at admin_ts
    input  ts_t           admin_ts,

    // uncross of a state command into continuous
    input  logic           uncross_wait,
    output logic           uncross_done,
    output commit_status_e uncross_status,
    output logic           uncross_ref_valid,
    output price_t         uncross_ref_price,

    // order directory
    output logic      dir_req_valid,
    output dir_req_t  dir_req,
    input  logic      dir_resp_valid,
    input  dir_resp_t dir_resp,
    input  logic      dir_hold,

    // order store
    output logic            rec_en,
    output logic            rec_we,
    output handle_t         rec_addr,
    output order_rec_t      rec_wdata,
    input  order_rec_t      rec_rdata,
    output logic            qty_en,
    output logic            qty_we,
    output handle_t         qty_addr,
    output order_qty_t      qty_wdata,
    input  order_qty_t      qty_rdata,
    output logic            lnext_en,
    output logic            lnext_we,
    output handle_t         lnext_addr,
    output handle_ptr_t     lnext_wdata,
    input  handle_ptr_t     lnext_rdata,
    output logic            lprev_en,
    output logic            lprev_we,
    output handle_t         lprev_addr,
    output handle_ptr_t     lprev_wdata,
    input  handle_ptr_t     lprev_rdata,
    input  logic            alloc_valid,
    input  handle_t         alloc_handle,
    output logic            alloc_take,
    output logic            free_valid,
    output handle_t         free_handle,
    input  logic            free_ready,
    output logic            sess_valid,
    input  logic            sess_ready,
    output session_req_t    sess_req,
    input  logic            sess_idle,
    output logic            open_rd_en,
    output gsession_t       open_rd_session,
    input  logic            open_rd_data,
    output logic            stab_rd_en,
    output gsession_t       stab_rd_session,
    input  session_entry_t  stab_rd_data,
    output logic            snext_rd_en,
    output handle_t         snext_rd_addr,
    input  session_link_t   snext_rd_data,
    output logic            lane_rd_en,
    output lane_word_addr_t lane_rd_addr,
    input  lane_word_rd_t   lane_rd_data,

    // price ladder
    output logic                                    ptr_en,
    output logic                                    ptr_we,
    output level_addr_t                             ptr_addr,
    output level_addr_t                             ptr_rd_addr,
    output level_ptr_t                              ptr_wdata,
    input  level_ptr_t                              ptr_rdata,
    input  logic                                    ptr_rd_occupied,
    output logic                                    agg_en,
    output logic                                    agg_we,
    output level_addr_t                             agg_addr,
    output agg_qty_t                                agg_wdata,
    input  agg_qty_t                                agg_rdata,
    output logic                                    mrt_en,
    output logic                                    mrt_we,
    output level_addr_t                             mrt_addr,
    output level_mrt_t                              mrt_wdata,
    input  level_mrt_t                              mrt_rdata,
    output bucket_stamp_t                           mrt_rd_stamp,
    output logic               [    MrtBuckets-1:0] mrt_rd_live_mask,
    input  logic                                    mrt_rd_clear,
    output logic                                    occ_valid,
    input  logic                                    occ_ready,
    output occ_req_t                                occ,
    input  best_t                                   best_bid         [NumInstruments],
    input  best_t                                   best_ask         [NumInstruments],
    input  logic               [NumInstruments-1:0] best_busy,
    output logic                                    search_valid,
    output level_search_req_t                       search_req,
    input  logic                                    search_resp_valid,
    input  level_search_resp_t                      search_resp,

    // reports and market data
    output logic      out_valid,
    input  logic      out_ready,
    output book_out_t out,

    // live settings of an instrument, for firings and walks
    output logic       cfg_rd_en,
    output instr_t     cfg_rd_instrument,
    input  event_cfg_t cfg_rd_data,

    output logic          book_idle,
    output book_count_t   count,
    output logic          wheel_empty,
    output wheel_status_t wheel_status
);


  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                                                       advance;
  logic                                                       issue_valid;
  book_ev_t                                                   issue_event;
  logic                                                       barrier_active;
  logic                                                       decided_valid;
  book_ev_t                                                   decided_event;

  logic                                                       lookup_dir_valid;
  dir_req_t                                                   lookup_dir_req;
  logic                                                       lookup_order_rd_en;
  handle_t                                                    lookup_order_rd_addr;
  logic                                                       lookup_level_rd_en;
  level_addr_t                                                lookup_level_rd_addr;
  logic                                                       prime_valid;
  book_ev_t                                                   prime_event;

  logic              [        LookupStages-1:0]               lookup_stage_valid;
  logic              [        LookupStages-1:0]               lookup_stage_book;
  instr_t                                                     lookup_stage_instrument[LookupStages];
  logic              [        LookupStages-1:0]               lookup_stage_directory;
  dir_set_t                                                   lookup_stage_set0      [LookupStages];
  dir_set_t                                                   lookup_stage_set1      [LookupStages];
  lane_t                                                      lookup_stage_lane      [LookupStages];
  logic              [        LookupStages-1:0]               lookup_stage_cam;
  logic              [        LookupStages-1:0]               lookup_stage_hc;
  logic              [        LookupStages-1:0]               lookup_stage_replace;
  logic              [        LookupStages-1:0]               lookup_stage_defer;
  logic              [        UpdateStages-1:0]               update_stage_replace;
  logic              [        UpdateStages-1:0]               update_stage_defer;
  logic              [          BookStages-1:0]               stage_replace;
  logic              [        UpdateStages-1:0]               update_stage_valid;
  logic              [        UpdateStages-1:0]               update_stage_book;
  instr_t                                                     update_stage_instrument[UpdateStages];
  logic              [          BookStages-1:0]               stage_book;
  instr_t                                                     stage_instrument       [  BookStages];
  logic              [$clog2(BookStages+1)-1:0]               stage_count;

  // mrt
  ts_t                                                        mrt_stamp_ts;
  bucket_stamp_t                                              mrt_stamp;
  logic              [          DwellWidth-1:0]               mrt_limit_low_ts;
  dwell_t                                                     mrt_limit_low_dwell;
  logic              [            DwellWidth:0]               mrt_limit_low;
  logic              [  TsWidth-DwellWidth-1:0]               mrt_limit_high_ts;
  logic                                                       mrt_limit_high_borrow;
  logic              [            DwellWidth:0]               mrt_limit_high;
  ts_t                                                        mrt_check_entry_ts;
  ts_t                                                        mrt_check_limit;
  logic                                                       mrt_check_underflow;
  mrt_mode_e                                                  mrt_check_mode;
  logic                                                       mrt_check_eligible;
  level_mrt_t                                                 mrt_new_stored;
  logic                                                       mrt_new_occupied;
  bucket_stamp_t                                              mrt_new_stamp;
  level_mrt_t                                                 mrt_new_aligned;
  level_mrt_t                                                 mrt_old_stored;
  logic                                                       mrt_old_occupied;
  bucket_stamp_t                                              mrt_old_stamp;
  level_mrt_t                                                 mrt_old_aligned;
  logic                                                       mrt_mass_clear;

  // update stages
  logic                                                       fill_go;
  fill_start_t                                                fill_start;
  logic                                                       fill_done;
  fill_result_t                                               fill_result;
  logic                                                       update_level_wr_en;
  level_addr_t                                                update_level_wr_addr;
  level_ptr_t                                                 update_ptr_wdata;
  agg_qty_t                                                   update_agg_wdata;
  level_mrt_t                                                 update_mrt_wdata;
  book_ev_t                                                   update_level_wr_event;
  logic                                                       update_rec_wr_en;
  handle_t                                                    update_rec_wr_addr;
  order_rec_t                                                 update_rec_wdata;
  logic                                                       update_qty_wr_en;
  handle_t                                                    update_qty_wr_addr;
  order_qty_t                                                 update_qty_wdata;
  logic                                                       update_lnext_wr_en;
  handle_t                                                    update_lnext_wr_addr;
  handle_ptr_t                                                update_lnext_wdata;
  logic                                                       update_lprev_wr_en;
  handle_t                                                    update_lprev_wr_addr;
  handle_ptr_t                                                update_lprev_wdata;
  logic                                                       update_dir_valid;
  dir_req_t                                                   update_dir_req;
  logic                                                       update_sess_push;
  session_req_t                                               update_sess_req;
  logic                                                       update_free_push;
  handle_t                                                    update_free_handle;
  logic                                                       update_occ_push;
  occ_req_t                                                   update_occ_req;
  logic                                                       update_item_valid;
  book_out_t                                                  update_item;
  logic                                                       count_event_done;
  logic                                                       count_reject;
  reason_e                                                    count_reason;
  logic                                                       count_deferred;
  logic                                                       count_fired;
  logic                                                       count_fire_late;
  logic                                                       count_mass_cancel;

  // wheel
  logic                                                       push_valid;
  wheel_entry_t                                               push_entry;
  bucket_t                                                    push_due_bucket;
  logic                                                       adv_valid;
  bucket_t                                                    adv_bucket;
  logic                                                       adv_done;
  logic                                                       adv_busy;
  logic                                                       fire_valid;
  logic                                                       fire_ready;
  wheel_entry_t                                               fire_entry;
  bucket_t                                                    fire_due_bucket;
  logic                                                       wheel_full;

  // cancels by handle and walks
  logic                                                       inject_valid;
  book_ev_t                                                   inject_event;
  logic                                                       inject_take;
  logic                                                       hold;
  logic                                                       held_valid;
  bucket_t                                                    held_bucket;
  logic                                                       walk_start;
  walk_cmd_t                                                  walk_start_cmd;
  vevent_t                                                    walk_start_vev;
  walk_count_e                                                walk_count;
  logic                                                       walk_active;
  logic                                                       walk_cmd_valid;
  logic                                                       walk_cmd_ready;
  walk_cmd_t                                                  walk_cmd;
  logic                                                       walk_hc_valid;
  logic                                                       walk_hc_ready;
  hcancel_t                                                   walk_hc;
  logic                                                       walk_done;
  logic                                                       hc_cfg_rd_en;
  count_t            [      NumInstruments-1:0][NumSides-1:0] side_count;
  instr_t                                                     hc_cfg_rd_instrument;

  // fill loop
  logic                                                       fill_active;
  logic                                                       fill_search_valid;
  level_search_req_t                                          fill_search_req;
  logic              [                     1:0]               phase;
  logic                                                       fill_level_rd_en;
  level_addr_t                                                fill_level_rd_addr;
  logic                                                       fill_level_wr_en;
  level_addr_t                                                fill_level_wr_addr;
  level_ptr_t                                                 fill_ptr_wdata;
  agg_qty_t                                                   fill_agg_wdata;
  logic                                                       fill_order_rd_en;
  handle_t                                                    fill_order_rd_addr;
  logic                                                       fill_qty_wr_en;
  handle_t                                                    fill_qty_wr_addr;
  order_qty_t                                                 fill_qty_wdata;
  logic                                                       fill_lnext_rd_en;
  handle_t                                                    fill_lnext_rd_addr;
  logic                                                       fill_lprev_wr_en;
  handle_t                                                    fill_lprev_wr_addr;
  handle_ptr_t                                                fill_lprev_wdata;
  logic                                                       fill_dir_valid;
  dir_req_t                                                   fill_dir_req;
  logic                                                       fill_sess_push;
  session_req_t                                               fill_sess_req;
  logic                                                       fill_free_push;
  handle_t                                                    fill_free_handle;
  logic                                                       fill_occ_push;
  occ_req_t                                                   fill_occ_req;
  logic                                                       fill_item_valid;
  book_out_t                                                  fill_item;
  logic                                                       count_fill;
  logic                                                       count_stp_cancel;
  logic                                                       fill_match_take;
  logic              [        MatchIdWidth-1:0]               match_id_q;

  // uncross
  logic                                                       uncross_start;
  vevent_t                                                    uncross_vev;
  logic                                                       uncross_busy;
  logic                                                       uncross_match_take;
  logic                                                       uncross_level_rd_en;
  level_addr_t                                                uncross_level_rd_addr;
  logic                                                       uncross_level_wr_en;
  level_addr_t                                                uncross_level_wr_addr;
  level_ptr_t                                                 uncross_ptr_wdata;
  agg_qty_t                                                   uncross_agg_wdata;
  logic                                                       uncross_search_valid;
  level_search_req_t                                          uncross_search_req;
  logic                                                       uncross_order_rd_en;
  handle_t                                                    uncross_order_rd_addr;
  logic                                                       uncross_qty_wr_en;
  handle_t                                                    uncross_qty_wr_addr;
  order_qty_t                                                 uncross_qty_wdata;
  logic                                                       uncross_lnext_rd_en;
  handle_t                                                    uncross_lnext_rd_addr;
  logic                                                       uncross_lnext_wr_en;
  handle_t                                                    uncross_lnext_wr_addr;
  handle_ptr_t                                                uncross_lnext_wdata;
  logic                                                       uncross_lprev_wr_en;
  handle_t                                                    uncross_lprev_wr_addr;
  handle_ptr_t                                                uncross_lprev_wdata;
  logic                                                       uncross_dir_valid;
  dir_req_t                                                   uncross_dir_req;
  logic                                                       uncross_sess_push;
  session_req_t                                               uncross_sess_req;
  logic                                                       uncross_free_push;
  handle_t                                                    uncross_free_handle;
  logic                                                       uncross_occ_push;
  occ_req_t                                                   uncross_occ_req;
  logic                                                       uncross_item_valid;
  book_out_t                                                  uncross_item;
  logic                                                       uncross_count_fill;
  logic                                                       uncross_count_stp;

  // removals and items of the fill loop or the uncross, which never run at once
  logic                                                       loop_sess_push;
  session_req_t                                               loop_sess_req;
  logic                                                       loop_free_push;
  handle_t                                                    loop_free_handle;
  logic                                                       loop_occ_push;
  occ_req_t                                                   loop_occ_req;
  logic                                                       loop_item_valid;
  book_out_t                                                  loop_item;

  // queues
  logic              [                     5:0]               out_room;
  logic                                                       out_empty;
  logic                                                       report_in_ready;
  logic              [                     3:0]               sess_room;
  logic              [                     3:0]               free_room;
  logic              [                     3:0]               occ_room;
  logic                                                       sess_empty;
  logic                                                       free_empty;
  logic              [      NumInstruments-1:0]               occ_pending;
  logic                                                       cross_quiet;
  logic                                                       issue_quiet;
  logic                                                       book_quiet;

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  amp_core_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .vev_valid       (vev_valid),
      .vev_ready       (vev_ready),
      .vev             (vev),
      .bucket_shift    (bucket_shift),
      .inject_valid    (inject_valid),
      .inject_event    (inject_event),
      .inject_take     (inject_take),
      .hold            (hold),
      .held_valid      (held_valid),
      .held_bucket     (held_bucket),
      .phase           (phase),
      .uncross_wait    (uncross_wait),
      .uncross_start   (uncross_start),
      .uncross_vev     (uncross_vev),
      .uncross_busy    (uncross_busy),
      .uncross_done    (uncross_done),
      .uncross_status  (uncross_status),
      .best_bid        (best_bid),
      .best_ask        (best_ask),
      .best_busy       (best_busy),
      .stage_book      (stage_book),
      .stage_instrument(stage_instrument),
      .stage_directory (lookup_stage_directory),
      .stage_set0      (lookup_stage_set0),
      .stage_set1      (lookup_stage_set1),
      .stage_lane      (lookup_stage_lane),
      .stage_cam       (lookup_stage_cam),
      .stage_hc        (lookup_stage_hc),
      .stage_replace   (stage_replace),
      .occ_pending     (occ_pending),
      .stage_count     (stage_count),
      .freeze          (!advance || dir_hold),
      .out_room        (out_room),
      .sess_room       (sess_room),
      .free_room       (free_room),
      .occ_room        (occ_room),
      .cross_quiet     (cross_quiet),
      .issue_quiet     (issue_quiet),
      .book_quiet      (book_quiet),
      .issue_valid     (issue_valid),
      .issue_event     (issue_event),
      .barrier_active  (barrier_active),
      .book_idle       (book_idle)
  );

  // ---------------------------------------------------------------------------
  // BOOK STAGES
  // ---------------------------------------------------------------------------
  // A directory hold stops issue and stages 0 to 5 only. Stages 7 to 9 push
  // every cycle they hold an event, so they drain, and stage 6 gets a bubble.
  amp_core_stage_lookup u_lookup (
      .clk                  (clk),
      .rst_n                (rst_n),
      .advance              (advance && !dir_hold),
      .issue_valid          (issue_valid),
      .issue_event          (issue_event),
      .dir_req_valid        (lookup_dir_valid),
      .dir_req              (lookup_dir_req),
      .dir_resp_valid       (dir_resp_valid),
      .dir_resp             (dir_resp),
      .open_rd_en           (open_rd_en),
      .open_rd_session      (open_rd_session),
      .open_rd_data         (open_rd_data),
      .order_rd_en          (lookup_order_rd_en),
      .order_rd_addr        (lookup_order_rd_addr),
      .rec_rdata            (rec_rdata),
      .qty_rdata            (qty_rdata),
      .lnext_rdata          (lnext_rdata),
      .lprev_rdata          (lprev_rdata),
      .alloc_valid          (alloc_valid),
      .level_rd_en          (lookup_level_rd_en),
      .level_rd_addr        (lookup_level_rd_addr),
      .ptr_rdata            (ptr_rdata),
      .ptr_rd_occupied      (ptr_rd_occupied),
      .agg_rdata            (agg_rdata),
      .mrt_rdata            (mrt_rdata),
      .mrt_stamp_ts         (mrt_stamp_ts),
      .mrt_stamp            (mrt_stamp),
      .mrt_limit_low_ts     (mrt_limit_low_ts),
      .mrt_limit_low_dwell  (mrt_limit_low_dwell),
      .mrt_limit_low        (mrt_limit_low),
      .mrt_limit_high_ts    (mrt_limit_high_ts),
      .mrt_limit_high_borrow(mrt_limit_high_borrow),
      .mrt_limit_high       (mrt_limit_high),
      .mrt_check_entry_ts   (mrt_check_entry_ts),
      .mrt_check_limit      (mrt_check_limit),
      .mrt_check_underflow  (mrt_check_underflow),
      .mrt_check_mode       (mrt_check_mode),
      .mrt_check_eligible   (mrt_check_eligible),
      .mrt_new_stored       (mrt_new_stored),
      .mrt_new_occupied     (mrt_new_occupied),
      .mrt_new_stamp        (mrt_new_stamp),
      .mrt_new_aligned      (mrt_new_aligned),
      .wheel_full           (wheel_full),
      .bucket_shift         (bucket_shift),
      .prime_valid          (prime_valid),
      .prime_event          (prime_event),
      .stage_valid          (lookup_stage_valid),
      .stage_book           (lookup_stage_book),
      .stage_instrument     (lookup_stage_instrument),
      .stage_directory      (lookup_stage_directory),
      .stage_set0           (lookup_stage_set0),
      .stage_set1           (lookup_stage_set1),
      .stage_lane           (lookup_stage_lane),
      .stage_cam            (lookup_stage_cam),
      .stage_hc             (lookup_stage_hc),
      .stage_replace        (lookup_stage_replace),
      .stage_defer          (lookup_stage_defer),
      .decided_valid        (decided_valid),
      .decided_event        (decided_event)
  );

  amp_mrt u_mrt (
      .stamp_ts         (mrt_stamp_ts),
      .bucket_shift     (bucket_shift),
      .stamp            (mrt_stamp),
      .limit_low_ts     (mrt_limit_low_ts),
      .limit_low_dwell  (mrt_limit_low_dwell),
      .limit_low        (mrt_limit_low),
      .limit_high_ts    (mrt_limit_high_ts),
      .limit_high_borrow(mrt_limit_high_borrow),
      .limit_high       (mrt_limit_high),
      .check_entry_ts   (mrt_check_entry_ts),
      .check_limit      (mrt_check_limit),
      .check_underflow  (mrt_check_underflow),
      .check_mode       (mrt_check_mode),
      .check_eligible   (mrt_check_eligible),
      .new_stored       (mrt_new_stored),
      .new_occupied     (mrt_new_occupied),
      .new_stamp        (mrt_new_stamp),
      .new_aligned      (mrt_new_aligned),
      .old_stored       (mrt_old_stored),
      .old_occupied     (mrt_old_occupied),
      .old_stamp        (mrt_old_stamp),
      .old_aligned      (mrt_old_aligned)
  );

  assign mrt_mass_clear = ptr_rd_occupied && mrt_rd_clear;

  amp_core_stage_update u_update (
      .clk               (clk),
      .rst_n             (rst_n),
      .advance           (advance),
      .decided_valid     (decided_valid && !dir_hold),
      .decided_event     (decided_event),
      .fill_go           (fill_go),
      .fill_start        (fill_start),
      .fill_done         (fill_done),
      .fill_result       (fill_result),
      .ptr_rdata         (ptr_rdata),
      .ptr_rd_occupied   (ptr_rd_occupied),
      .agg_rdata         (agg_rdata),
      .mrt_rdata         (mrt_rdata),
      .mrt_old_stored    (mrt_old_stored),
      .mrt_old_occupied  (mrt_old_occupied),
      .mrt_old_stamp     (mrt_old_stamp),
      .mrt_old_aligned   (mrt_old_aligned),
      .mrt_mass_stamp    (mrt_rd_stamp),
      .mrt_mass_live_mask(mrt_rd_live_mask),
      .mrt_mass_clear    (mrt_mass_clear),
      .level_wr_en       (update_level_wr_en),
      .level_wr_addr     (update_level_wr_addr),
      .ptr_wdata         (update_ptr_wdata),
      .agg_wdata         (update_agg_wdata),
      .mrt_wdata         (update_mrt_wdata),
      .level_wr_event    (update_level_wr_event),
      .rec_wr_en         (update_rec_wr_en),
      .rec_wr_addr       (update_rec_wr_addr),
      .rec_wdata         (update_rec_wdata),
      .qty_wr_en         (update_qty_wr_en),
      .qty_wr_addr       (update_qty_wr_addr),
      .qty_wdata         (update_qty_wdata),
      .lnext_wr_en       (update_lnext_wr_en),
      .lnext_wr_addr     (update_lnext_wr_addr),
      .lnext_wdata       (update_lnext_wdata),
      .lprev_wr_en       (update_lprev_wr_en),
      .lprev_wr_addr     (update_lprev_wr_addr),
      .lprev_wdata       (update_lprev_wdata),
      .alloc_handle      (alloc_handle),
      .alloc_take        (alloc_take),
      .dir_req_valid     (update_dir_valid),
      .dir_req           (update_dir_req),
      .sess_push         (update_sess_push),
      .sess_push_req     (update_sess_req),
      .free_push         (update_free_push),
      .free_push_handle  (update_free_handle),
      .occ_push          (update_occ_push),
      .occ_push_req      (update_occ_req),
      .item_valid        (update_item_valid),
      .item              (update_item),
      .bucket_shift      (bucket_shift),
      .push_valid        (push_valid),
      .push_entry        (push_entry),
      .push_due_bucket   (push_due_bucket),
      .walk_start        (walk_start),
      .walk_start_cmd    (walk_start_cmd),
      .walk_start_vev    (walk_start_vev),
      .walk_count        (walk_count),
      .count_event_done  (count_event_done),
      .count_reject      (count_reject),
      .count_reason      (count_reason),
      .count_deferred    (count_deferred),
      .count_fired       (count_fired),
      .count_fire_late   (count_fire_late),
      .stage_valid       (update_stage_valid),
      .stage_book        (update_stage_book),
      .stage_instrument  (update_stage_instrument),
      .stage_replace     (update_stage_replace),
      .stage_defer       (update_stage_defer)
  );

  // ---------------------------------------------------------------------------
  // TIMER WHEEL
  // ---------------------------------------------------------------------------
  amp_mrt_wheel u_wheel (
      .clk            (clk),
      .rst_n          (rst_n),
      .bucket_shift   (bucket_shift),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .push_due_bucket(push_due_bucket),
      .adv_valid      (adv_valid),
      .adv_bucket     (adv_bucket),
      .adv_done       (adv_done),
      .adv_busy       (adv_busy),
      .fire_valid     (fire_valid),
      .fire_ready     (fire_ready),
      .fire_entry     (fire_entry),
      .fire_due_bucket(fire_due_bucket),
      .count          (wheel_status.count),
      .high_water     (wheel_status.high_water),
      .empty          (wheel_empty),
      .full           (wheel_full)
  );

  // ---------------------------------------------------------------------------
  // DRAIN AND WALKS
  // ---------------------------------------------------------------------------
  amp_core_hc u_hc (
      .clk              (clk),
      .rst_n            (rst_n),
      .bucket_shift     (bucket_shift),
      .held_valid       (held_valid),
      .held_bucket      (held_bucket),
      .admin_wait       (admin_wait),
      .admin_ts         (admin_ts),
      .hold             (hold),
      .inject_valid     (inject_valid),
      .inject_event     (inject_event),
      .inject_take      (inject_take),
      .barrier_active   (barrier_active),
      .defer_in_flight  (|{lookup_stage_defer, update_stage_defer}),
      .stages_empty     (stage_count == '0),
      .adv_valid        (adv_valid),
      .adv_bucket       (adv_bucket),
      .adv_done         (adv_done),
      .adv_busy         (adv_busy),
      .wheel_empty      (wheel_empty),
      .fire_valid       (fire_valid),
      .fire_ready       (fire_ready),
      .fire_entry       (fire_entry),
      .fire_due_bucket  (fire_due_bucket),
      .cfg_rd_en        (hc_cfg_rd_en),
      .cfg_rd_instrument(hc_cfg_rd_instrument),
      .cfg_rd_data      (cfg_rd_data),
      .walk_start       (walk_start),
      .walk_start_cmd   (walk_start_cmd),
      .walk_start_vev   (walk_start_vev),
      .walk_count       (walk_count),
      .walk_active      (walk_active),
      .cmd_valid        (walk_cmd_valid),
      .cmd_ready        (walk_cmd_ready),
      .cmd              (walk_cmd),
      .hc_valid         (walk_hc_valid),
      .hc_ready         (walk_hc_ready),
      .hc               (walk_hc),
      .walk_done        (walk_done),
      .count_mass_cancel(count_mass_cancel)
  );

  // ---------------------------------------------------------------------------
  // WALKER
  // ---------------------------------------------------------------------------
  // During a walk only cancels by handle are in the stages, which enter on
  // phase 0. They read the level in stage 4 and write it in stage 7 (phases 0
  // and 3), and read the level links in stage 3 and write them in stage 6
  // (phases 3 and 2). The walker reads the level port in phases 1 and 2 and
  // the level-next port in phases 0 and 1.
  logic              walk_level_rd_gnt;
  logic              walk_level_rd_en;
  level_addr_t       walk_level_rd_addr;
  logic              walk_lnext_rd_gnt;
  logic              walk_lnext_rd_en;
  handle_t           walk_lnext_rd_addr;
  logic              walk_search_valid;
  level_search_req_t walk_search_req;
  logic              walk_cfg_rd_en;
  instr_t            walk_cfg_rd_instrument;
  logic              walk_busy;
  count_t            walk_side_count        [NumInstruments][NumSides];

  assign walk_level_rd_gnt = walk_active && (phase == 2'd1 || phase == 2'd2);
  assign walk_lnext_rd_gnt = walk_active && (phase == 2'd0 || phase == 2'd1);

  always_comb begin
    for (int i = 0; i < NumInstruments; i++) begin
      for (int side = 0; side < NumSides; side++) begin
        walk_side_count[i][side] = side_count[i][side];
      end
    end
  end

  amp_core_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (walk_cmd_valid),
      .cmd_ready        (walk_cmd_ready),
      .cmd              (walk_cmd),
      .hc_valid         (walk_hc_valid),
      .hc_ready         (walk_hc_ready),
      .hc               (walk_hc),
      .busy             (walk_busy),
      .done             (walk_done),
      .side_count       (walk_side_count),
      .stab_rd_en       (stab_rd_en),
      .stab_rd_session  (stab_rd_session),
      .stab_rd_data     (stab_rd_data),
      .snext_rd_en      (snext_rd_en),
      .snext_rd_addr    (snext_rd_addr),
      .snext_rd_data    (snext_rd_data),
      .lane_rd_en       (lane_rd_en),
      .lane_rd_addr     (lane_rd_addr),
      .lane_rd_data     (lane_rd_data),
      .cfg_rd_en        (walk_cfg_rd_en),
      .cfg_rd_instrument(walk_cfg_rd_instrument),
      .cfg_rd_data      (cfg_rd_data),
      .best_bid         (best_bid),
      .best_ask         (best_ask),
      .search_valid     (walk_search_valid),
      .search_req       (walk_search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp      (search_resp),
      .level_rd_gnt     (walk_level_rd_gnt),
      .level_rd_en      (walk_level_rd_en),
      .level_rd_addr    (walk_level_rd_addr),
      .ptr_rdata        (ptr_rdata),
      .ptr_rd_occupied  (ptr_rd_occupied),
      .lnext_rd_gnt     (walk_lnext_rd_gnt),
      .lnext_rd_en      (walk_lnext_rd_en),
      .lnext_rd_addr    (walk_lnext_rd_addr),
      .lnext_rdata      (lnext_rdata)
  );

  assign cfg_rd_en         = walk_active ? walk_cfg_rd_en : hc_cfg_rd_en;
  assign cfg_rd_instrument = walk_active ? walk_cfg_rd_instrument : hc_cfg_rd_instrument;

  // ---------------------------------------------------------------------------
  // FILL LOOP
  // ---------------------------------------------------------------------------
  amp_core_fill u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold             (dir_hold),
      .prime_valid      (prime_valid),
      .prime_event      (prime_event),
      .go               (fill_go),
      .start            (fill_start),
      .done             (fill_done),
      .result           (fill_result),
      .active           (fill_active),
      .match_id         (match_id_q),
      .match_take       (fill_match_take),
      .level_rd_en      (fill_level_rd_en),
      .level_rd_addr    (fill_level_rd_addr),
      .ptr_rdata        (ptr_rdata),
      .agg_rdata        (agg_rdata),
      .level_wr_en      (fill_level_wr_en),
      .level_wr_addr    (fill_level_wr_addr),
      .ptr_wdata        (fill_ptr_wdata),
      .agg_wdata        (fill_agg_wdata),
      .search_valid     (fill_search_valid),
      .search_req       (fill_search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp      (search_resp),
      .order_rd_en      (fill_order_rd_en),
      .order_rd_addr    (fill_order_rd_addr),
      .rec_rdata        (rec_rdata),
      .qty_rdata        (qty_rdata),
      .qty_wr_en        (fill_qty_wr_en),
      .qty_wr_addr      (fill_qty_wr_addr),
      .qty_wdata        (fill_qty_wdata),
      .lnext_rd_en      (fill_lnext_rd_en),
      .lnext_rd_addr    (fill_lnext_rd_addr),
      .lnext_rdata      (lnext_rdata),
      .lprev_wr_en      (fill_lprev_wr_en),
      .lprev_wr_addr    (fill_lprev_wr_addr),
      .lprev_wdata      (fill_lprev_wdata),
      .dir_req_valid    (fill_dir_valid),
      .dir_req          (fill_dir_req),
      .sess_push        (fill_sess_push),
      .sess_push_req    (fill_sess_req),
      .free_push        (fill_free_push),
      .free_push_handle (fill_free_handle),
      .occ_push         (fill_occ_push),
      .occ_push_req     (fill_occ_req),
      .out_room         (out_room),
      .sess_room        (sess_room),
      .free_room        (free_room),
      .occ_room         (occ_room),
      .item_valid       (fill_item_valid),
      .item             (fill_item),
      .count_fill       (count_fill),
      .count_stp_cancel (count_stp_cancel)
  );

  // ---------------------------------------------------------------------------
  // MATCH IDS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_id_q <= '0;
    end else if (fill_match_take || uncross_match_take) begin
      match_id_q <= match_id_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // UNCROSS
  // ---------------------------------------------------------------------------
  // MRT in an uncross is judged at the time of the last message event, since
  // the stamp of an admin event moves with time events.
  ts_t    message_ts_q;
  best_t  uncross_best_bid_q;
  best_t  uncross_best_ask_q;
  logic   uncross_settled_q;
  instr_t uncross_instrument;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_ts_q <= '0;
    end else if (vev_valid && vev_ready && vev.ev.kind == EV_MESSAGE) begin
      message_ts_q <= vev.ev.ts;
    end
  end

  assign uncross_instrument = uncross_vev.instrument;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncross_settled_q <= 1'b0;
    end else begin
      uncross_settled_q <= !occ_pending[uncross_instrument] && !best_busy[uncross_instrument] &&
                           !uncross_occ_push;
    end
  end

  always_ff @(posedge clk) begin
    uncross_best_bid_q <= best_bid[uncross_instrument];
    uncross_best_ask_q <= best_ask[uncross_instrument];
  end

  amp_auction_uncross u_uncross (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (uncross_start),
      .instrument       (uncross_instrument),
      .cfg              (uncross_vev.cfg),
      .ref_price        (uncross_vev.ref_price),
      .seq              (uncross_vev.ev.seq),
      .ts               (uncross_vev.ev.ts),
      .mrt_ts           (message_ts_q),
      .match_id         (match_id_q),
      .match_take       (uncross_match_take),
      .busy             (uncross_busy),
      .done             (uncross_done),
      .status           (uncross_status),
      .ref_valid        (uncross_ref_valid),
      .ref_price_out    (uncross_ref_price),
      .best_bid         (uncross_best_bid_q),
      .best_ask         (uncross_best_ask_q),
      .book_settled     (uncross_settled_q),
      .level_rd_en      (uncross_level_rd_en),
      .level_rd_addr    (uncross_level_rd_addr),
      .ptr_rdata        (ptr_rdata),
      .agg_rdata        (agg_rdata),
      .ptr_rd_occupied  (ptr_rd_occupied),
      .level_wr_en      (uncross_level_wr_en),
      .level_wr_addr    (uncross_level_wr_addr),
      .ptr_wdata        (uncross_ptr_wdata),
      .agg_wdata        (uncross_agg_wdata),
      .search_valid     (uncross_search_valid),
      .search_req       (uncross_search_req),
      .search_resp_valid(search_resp_valid),
      .search_resp      (search_resp),
      .order_rd_en      (uncross_order_rd_en),
      .order_rd_addr    (uncross_order_rd_addr),
      .rec_rdata        (rec_rdata),
      .qty_rdata        (qty_rdata),
      .qty_wr_en        (uncross_qty_wr_en),
      .qty_wr_addr      (uncross_qty_wr_addr),
      .qty_wdata        (uncross_qty_wdata),
      .lnext_rd_en      (uncross_lnext_rd_en),
      .lnext_rd_addr    (uncross_lnext_rd_addr),
      .lnext_rdata      (lnext_rdata),
      .lnext_wr_en      (uncross_lnext_wr_en),
      .lnext_wr_addr    (uncross_lnext_wr_addr),
      .lnext_wdata      (uncross_lnext_wdata),
      .lprev_wr_en      (uncross_lprev_wr_en),
      .lprev_wr_addr    (uncross_lprev_wr_addr),
      .lprev_wdata      (uncross_lprev_wdata),
      .dir_req_valid    (uncross_dir_valid),
      .dir_req          (uncross_dir_req),
      .sess_push        (uncross_sess_push),
      .sess_push_req    (uncross_sess_req),
      .free_push        (uncross_free_push),
      .free_push_handle (uncross_free_handle),
      .occ_push         (uncross_occ_push),
      .occ_push_req     (uncross_occ_req),
      .out_room         (out_room),
      .sess_room        (sess_room),
      .free_room        (free_room),
      .occ_room         (occ_room),
      .item_valid       (uncross_item_valid),
      .item             (uncross_item),
      .count_fill       (uncross_count_fill),
      .count_stp        (uncross_count_stp)
  );

  // ---------------------------------------------------------------------------
  // PORT SCHEDULE
  // ---------------------------------------------------------------------------
  amp_core_schedule u_schedule (
      .lookup_dir_valid     (lookup_dir_valid),
      .lookup_dir_req       (lookup_dir_req),
      .lookup_order_rd_en   (lookup_order_rd_en),
      .lookup_order_rd_addr (lookup_order_rd_addr),
      .lookup_level_rd_en   (lookup_level_rd_en),
      .lookup_level_rd_addr (lookup_level_rd_addr),
      .update_dir_valid     (update_dir_valid),
      .update_dir_req       (update_dir_req),
      .update_level_wr_en   (update_level_wr_en),
      .update_level_wr_addr (update_level_wr_addr),
      .update_ptr_wdata     (update_ptr_wdata),
      .update_agg_wdata     (update_agg_wdata),
      .update_mrt_wdata     (update_mrt_wdata),
      .update_rec_wr_en     (update_rec_wr_en),
      .update_rec_wr_addr   (update_rec_wr_addr),
      .update_rec_wdata     (update_rec_wdata),
      .update_qty_wr_en     (update_qty_wr_en),
      .update_qty_wr_addr   (update_qty_wr_addr),
      .update_qty_wdata     (update_qty_wdata),
      .update_lnext_wr_en   (update_lnext_wr_en),
      .update_lnext_wr_addr (update_lnext_wr_addr),
      .update_lnext_wdata   (update_lnext_wdata),
      .update_lprev_wr_en   (update_lprev_wr_en),
      .update_lprev_wr_addr (update_lprev_wr_addr),
      .update_lprev_wdata   (update_lprev_wdata),
      .fill_level_rd_en     (fill_level_rd_en),
      .fill_level_rd_addr   (fill_level_rd_addr),
      .fill_level_wr_en     (fill_level_wr_en),
      .fill_level_wr_addr   (fill_level_wr_addr),
      .fill_ptr_wdata       (fill_ptr_wdata),
      .fill_agg_wdata       (fill_agg_wdata),
      .fill_search_valid    (fill_search_valid),
      .fill_search_req      (fill_search_req),
      .fill_order_rd_en     (fill_order_rd_en),
      .fill_order_rd_addr   (fill_order_rd_addr),
      .fill_qty_wr_en       (fill_qty_wr_en),
      .fill_qty_wr_addr     (fill_qty_wr_addr),
      .fill_qty_wdata       (fill_qty_wdata),
      .fill_lnext_rd_en     (fill_lnext_rd_en),
      .fill_lnext_rd_addr   (fill_lnext_rd_addr),
      .fill_lprev_wr_en     (fill_lprev_wr_en),
      .fill_lprev_wr_addr   (fill_lprev_wr_addr),
      .fill_lprev_wdata     (fill_lprev_wdata),
      .fill_dir_valid       (fill_dir_valid),
      .fill_dir_req         (fill_dir_req),
      .fill_sess_push       (fill_sess_push),
      .fill_sess_req        (fill_sess_req),
      .fill_free_push       (fill_free_push),
      .fill_free_handle     (fill_free_handle),
      .fill_occ_push        (fill_occ_push),
      .fill_occ_req         (fill_occ_req),
      .fill_item_valid      (fill_item_valid),
      .fill_item            (fill_item),
      .uncross_busy         (uncross_busy),
      .uncross_level_rd_en  (uncross_level_rd_en),
      .uncross_level_rd_addr(uncross_level_rd_addr),
      .uncross_level_wr_en  (uncross_level_wr_en),
      .uncross_level_wr_addr(uncross_level_wr_addr),
      .uncross_ptr_wdata    (uncross_ptr_wdata),
      .uncross_agg_wdata    (uncross_agg_wdata),
      .uncross_search_valid (uncross_search_valid),
      .uncross_search_req   (uncross_search_req),
      .uncross_order_rd_en  (uncross_order_rd_en),
      .uncross_order_rd_addr(uncross_order_rd_addr),
      .uncross_qty_wr_en    (uncross_qty_wr_en),
      .uncross_qty_wr_addr  (uncross_qty_wr_addr),
      .uncross_qty_wdata    (uncross_qty_wdata),
      .uncross_lnext_rd_en  (uncross_lnext_rd_en),
      .uncross_lnext_rd_addr(uncross_lnext_rd_addr),
      .uncross_lnext_wr_en  (uncross_lnext_wr_en),
      .uncross_lnext_wr_addr(uncross_lnext_wr_addr),
      .uncross_lnext_wdata  (uncross_lnext_wdata),
      .uncross_lprev_wr_en  (uncross_lprev_wr_en),
      .uncross_lprev_wr_addr(uncross_lprev_wr_addr),
      .uncross_lprev_wdata  (uncross_lprev_wdata),
      .uncross_dir_valid    (uncross_dir_valid),
      .uncross_dir_req      (uncross_dir_req),
      .uncross_sess_push    (uncross_sess_push),
      .uncross_sess_req     (uncross_sess_req),
      .uncross_free_push    (uncross_free_push),
      .uncross_free_handle  (uncross_free_handle),
      .uncross_occ_push     (uncross_occ_push),
      .uncross_occ_req      (uncross_occ_req),
      .uncross_item_valid   (uncross_item_valid),
      .uncross_item         (uncross_item),
      .walk_level_rd_en     (walk_level_rd_en),
      .walk_level_rd_addr   (walk_level_rd_addr),
      .walk_lnext_rd_en     (walk_lnext_rd_en),
      .walk_lnext_rd_addr   (walk_lnext_rd_addr),
      .walk_search_valid    (walk_search_valid),
      .walk_search_req      (walk_search_req),
      .loop_sess_push       (loop_sess_push),
      .loop_sess_req        (loop_sess_req),
      .loop_free_push       (loop_free_push),
      .loop_free_handle     (loop_free_handle),
      .loop_occ_push        (loop_occ_push),
      .loop_occ_req         (loop_occ_req),
      .loop_item_valid      (loop_item_valid),
      .loop_item            (loop_item),
      .dir_req_valid        (dir_req_valid),
      .dir_req              (dir_req),
      .ptr_en               (ptr_en),
      .ptr_we               (ptr_we),
      .ptr_addr             (ptr_addr),
      .ptr_rd_addr          (ptr_rd_addr),
      .ptr_wdata            (ptr_wdata),
      .agg_en               (agg_en),
      .agg_we               (agg_we),
      .agg_addr             (agg_addr),
      .agg_wdata            (agg_wdata),
      .mrt_en               (mrt_en),
      .mrt_we               (mrt_we),
      .mrt_addr             (mrt_addr),
      .mrt_wdata            (mrt_wdata),
      .search_valid         (search_valid),
      .search_req           (search_req),
      .rec_en               (rec_en),
      .rec_we               (rec_we),
      .rec_addr             (rec_addr),
      .rec_wdata            (rec_wdata),
      .qty_en               (qty_en),
      .qty_we               (qty_we),
      .qty_addr             (qty_addr),
      .qty_wdata            (qty_wdata),
      .lnext_en             (lnext_en),
      .lnext_we             (lnext_we),
      .lnext_addr           (lnext_addr),
      .lnext_wdata          (lnext_wdata),
      .lprev_en             (lprev_en),
      .lprev_we             (lprev_we),
      .lprev_addr           (lprev_addr),
      .lprev_wdata          (lprev_wdata)
  );

  // ---------------------------------------------------------------------------
  // SESSION, FREE LIST AND OCCUPANCY QUEUES
  // ---------------------------------------------------------------------------
  logic sess_in_ready;
  logic free_in_ready;
  logic occ_in_ready;
  logic queues_empty;

  amp_core_queues u_queues (
      .clk             (clk),
      .rst_n           (rst_n),
      .update_sess_push(update_sess_push),
      .update_sess_req (update_sess_req),
      .fill_sess_push  (loop_sess_push),
      .fill_sess_req   (loop_sess_req),
      .update_free_push(update_free_push),
      .update_free     (update_free_handle),
      .fill_free_push  (loop_free_push),
      .fill_free       (loop_free_handle),
      .update_occ_push (update_occ_push),
      .update_occ_req  (update_occ_req),
      .fill_occ_push   (loop_occ_push),
      .fill_occ_req    (loop_occ_req),
      .sess_valid      (sess_valid),
      .sess_ready      (sess_ready),
      .sess_req        (sess_req),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_handle     (free_handle),
      .occ_valid       (occ_valid),
      .occ_ready       (occ_ready),
      .occ             (occ),
      .sess_in_ready   (sess_in_ready),
      .free_in_ready   (free_in_ready),
      .occ_in_ready    (occ_in_ready),
      .sess_room       (sess_room),
      .free_room       (free_room),
      .occ_room        (occ_room),
      .sess_empty      (sess_empty),
      .free_empty      (free_empty),
      .issue_empty     (queues_empty),
      .occ_pending     (occ_pending)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  amp_core_report u_report (
      .clk             (clk),
      .rst_n           (rst_n),
      .stage_item_valid(update_item_valid),
      .stage_item      (update_item),
      .fill_item_valid (loop_item_valid),
      .fill_item       (loop_item),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out             (out),
      .push_ready      (report_in_ready),
      .room            (out_room),
      .empty           (out_empty)
  );

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  amp_core_status u_status (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lookup_stage_valid     (lookup_stage_valid),
      .lookup_stage_book      (lookup_stage_book),
      .lookup_stage_instrument(lookup_stage_instrument),
      .lookup_stage_replace   (lookup_stage_replace),
      .update_stage_valid     (update_stage_valid),
      .update_stage_book      (update_stage_book),
      .update_stage_instrument(update_stage_instrument),
      .update_stage_replace   (update_stage_replace),
      .stage_book             (stage_book),
      .stage_instrument       (stage_instrument),
      .stage_replace          (stage_replace),
      .stage_count            (stage_count),
      .fill_active            (fill_active),
      .free_empty             (free_empty),
      .queues_empty           (queues_empty),
      .sess_empty             (sess_empty),
      .sess_idle              (sess_idle),
      .cross_quiet            (cross_quiet),
      .issue_quiet            (issue_quiet),
      .book_quiet             (book_quiet),
      .count_event_done       (count_event_done),
      .count_reject           (count_reject),
      .count_reason           (count_reason),
      .count_deferred         (count_deferred),
      .count_fired            (count_fired),
      .count_fire_late        (count_fire_late),
      .count_mass_cancel      (count_mass_cancel),
      .count_fill             (count_fill),
      .count_stp_cancel       (count_stp_cancel),
      .uncross_count_fill     (uncross_count_fill),
      .uncross_count_stp      (uncross_count_stp),
      .uncross_done           (uncross_done),
      .count                  (count),
      .update_sess_push       (update_sess_push),
      .update_sess_req        (update_sess_req),
      .loop_sess_push         (loop_sess_push),
      .loop_sess_req          (loop_sess_req),
      .side_count             (side_count)
  );


  logic unused_ok;

  assign unused_ok = &{
    1'b0, out_empty, sess_in_ready, free_in_ready, occ_in_ready, walk_busy, uncross_vev
  };

endmodule
