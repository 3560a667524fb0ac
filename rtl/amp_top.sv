// Top level of the matching engine: lanes, sequencer, engine, publisher and registers.
module amp_top
  import amp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // time of day
    input ts_t tod,

    // ingress lanes
    input  logic [NumLanes-1:0]                       s_tvalid,
    output logic [NumLanes-1:0]                       s_tready,
    input  logic [NumLanes-1:0][IngressDataWidth-1:0] s_tdata,
    input  logic [NumLanes-1:0]                       s_tlast,

    // reports
    output logic                       rpt_tvalid,
    input  logic                       rpt_tready,
    output logic [ReportDataWidth-1:0] rpt_tdata,
    output logic                       rpt_tlast,

    // market data
    output logic                   md_tvalid,
    input  logic                   md_tready,
    output logic [MdDataWidth-1:0] md_tdata,
    output logic                   md_tlast,

    // registers
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [  AxilAddrWidth-1:0] s_axil_awaddr,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [  AxilDataWidth-1:0] s_axil_wdata,
    input  logic [AxilDataWidth/8-1:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [  AxilAddrWidth-1:0] s_axil_araddr,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [  AxilDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // status
    output logic init_done
);

  localparam int unsigned ReportQueueDepth = 8;
  localparam int unsigned MdQueueDepth = 8;
  localparam int unsigned ReportLevelWidth = $clog2(ReportQueueDepth + 1);
  localparam int unsigned MdLevelWidth = $clog2(MdQueueDepth + 1);

  // RESET
  logic rst_n_sync;

  amp_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // INITIALIZATION
  logic [NumLanes-1:0] lane_top_sweep_done;
  logic                engine_top_sweep_done;
  logic                init_done_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_done_q <= &lane_top_sweep_done && engine_top_sweep_done;
    end
  end

  assign init_done = init_done_q;

  // REGISTER-SIDE SIGNALS
  seq_cfg_t                      csr_seq_cfg;
  session_write_t                csr_lane_session_wr;
  shadow_write_t                 csr_engine_shadow_wr;
  logic                          csr_engine_shadow_rd_en;
  instr_t                        csr_engine_shadow_rd_instrument;
  logic           [         3:0] csr_engine_shadow_rd_field;
  logic           [        31:0] engine_csr_shadow_rd_data;
  logic                          csr_engine_live_rd_en;
  instr_t                        csr_engine_live_rd_instrument;
  logic           [         3:0] csr_engine_live_rd_field;
  logic           [        31:0] engine_csr_live_rd_data;
  logic                          csr_seq_adm_valid;
  logic                          seq_csr_adm_ready;
  admin_cmd_t                    csr_seq_adm;

  // LANE CHECKERS
  logic           [NumLanes-1:0] lane_seq_msg_valid;
  logic           [NumLanes-1:0] seq_lane_msg_ready;
  lane_msg_t                     lane_seq_msg                    [NumLanes];
  logic           [NumLanes-1:0] lane_seq_stall;
  logic           [NumLanes-1:0] lane_pub_rej_valid;
  logic           [NumLanes-1:0] pub_lane_rej_ready;
  lane_reject_t                  lane_pub_rej                    [NumLanes];
  logic           [NumLanes-1:0] lane_csr_accept_pulse;
  logic           [NumLanes-1:0] lane_csr_reject_pulse;
  reason_e                       lane_csr_reject_reason          [NumLanes];

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    amp_lane_checker #(
        .Lane(lane)
    ) u_lane_checker (
        .clk          (clk),
        .rst_n        (rst_n_sync),
        .init_done    (init_done_q),
        .sweep_done   (lane_top_sweep_done[lane]),
        .s_tvalid     (s_tvalid[lane]),
        .s_tready     (s_tready[lane]),
        .s_tdata      (s_tdata[lane]),
        .s_tlast      (s_tlast[lane]),
        .tod          (tod),
        .skew_bound   (csr_seq_cfg.skew_bound),
        .session_wr   (csr_lane_session_wr),
        .msg_valid    (lane_seq_msg_valid[lane]),
        .msg_ready    (seq_lane_msg_ready[lane]),
        .msg          (lane_seq_msg[lane]),
        .lane_stall   (lane_seq_stall[lane]),
        .rej_valid    (lane_pub_rej_valid[lane]),
        .rej_ready    (pub_lane_rej_ready[lane]),
        .rej          (lane_pub_rej[lane]),
        .accept_pulse (lane_csr_accept_pulse[lane]),
        .reject_pulse (lane_csr_reject_pulse[lane]),
        .reject_reason(lane_csr_reject_reason[lane])
    );
  end

  // SEQUENCER
  logic                         seq_engine_ev_valid;
  logic                         engine_seq_ev_ready;
  event_t                       seq_engine_ev;
  logic                         seq_pub_rej_valid;
  logic                         pub_seq_rej_ready;
  lane_reject_t                 seq_pub_rej;
  lane_health_t                 seq_csr_health          [NumLanes];
  bucket_shift_t                engine_seq_bucket_shift;
  logic          [NumLanes-1:0] seq_csr_timeout_pulse;
  logic          [NumLanes-1:0] seq_csr_rejoin_pulse;

  amp_sequencer u_sequencer (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .init_done     (init_done_q),
      .lane_msg_valid(lane_seq_msg_valid),
      .lane_msg_ready(seq_lane_msg_ready),
      .lane_msg      (lane_seq_msg),
      .lane_stall    (lane_seq_stall),
      .tod           (tod),
      .cfg           (csr_seq_cfg),
      .bucket_shift  (engine_seq_bucket_shift),
      .adm_valid     (csr_seq_adm_valid),
      .adm_ready     (seq_csr_adm_ready),
      .adm           (csr_seq_adm),
      .ev_valid      (seq_engine_ev_valid),
      .ev_ready      (engine_seq_ev_ready),
      .ev            (seq_engine_ev),
      .rej_valid     (seq_pub_rej_valid),
      .rej_ready     (pub_seq_rej_ready),
      .rej           (seq_pub_rej),
      .health        (seq_csr_health),
      .timeout_pulse (seq_csr_timeout_pulse),
      .rejoin_pulse  (seq_csr_rejoin_pulse)
  );

  // ENGINE
  logic                          engine_pub_out_valid;
  logic                          pub_engine_out_ready;
  book_out_t                     engine_pub_out;
  commit_status_e                engine_csr_commit_status;
  instr_field_t                  engine_csr_commit_instrument;
  trading_state_e                engine_csr_instr_state       [NumInstruments];
  book_count_t                   engine_csr_count;
  logic           [NumLanes-1:0] engine_csr_cam_used;
  count_t                        engine_csr_live_orders;
  wheel_status_t                 engine_csr_wheel_status;
  logic                          engine_csr_dir_relocated;

  amp_engine u_engine (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .ev_valid              (seq_engine_ev_valid),
      .ev_ready              (engine_seq_ev_ready),
      .ev                    (seq_engine_ev),
      .out_valid             (engine_pub_out_valid),
      .out_ready             (pub_engine_out_ready),
      .out                   (engine_pub_out),
      .shadow_wr             (csr_engine_shadow_wr),
      .shadow_rd_en          (csr_engine_shadow_rd_en),
      .shadow_rd_instrument  (csr_engine_shadow_rd_instrument),
      .shadow_rd_field       (csr_engine_shadow_rd_field),
      .shadow_rd_data        (engine_csr_shadow_rd_data),
      .live_rd_en            (csr_engine_live_rd_en),
      .live_rd_instrument    (csr_engine_live_rd_instrument),
      .live_rd_field         (csr_engine_live_rd_field),
      .live_rd_data          (engine_csr_live_rd_data),
      .last_commit_status    (engine_csr_commit_status),
      .last_commit_instrument(engine_csr_commit_instrument),
      .bucket_shift          (engine_seq_bucket_shift),
      .instr_state           (engine_csr_instr_state),
      .count                 (engine_csr_count),
      .cam_used              (engine_csr_cam_used),
      .dir_relocated         (engine_csr_dir_relocated),
      .live_orders           (engine_csr_live_orders),
      .sweep_done            (engine_top_sweep_done),
      .wheel_status          (engine_csr_wheel_status)
  );

  // PUBLISHER
  logic [ReportLevelWidth-1:0] pub_csr_report_level;
  logic [    MdLevelWidth-1:0] pub_csr_md_level;

  amp_publisher #(
      .ReportQueueDepth(ReportQueueDepth),
      .MdQueueDepth    (MdQueueDepth)
  ) u_publisher (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .init_done           (init_done_q),
      .book_valid          (engine_pub_out_valid),
      .book_ready          (pub_engine_out_ready),
      .book                (engine_pub_out),
      .lane_rej_valid      (lane_pub_rej_valid),
      .lane_rej_ready      (pub_lane_rej_ready),
      .lane_rej            (lane_pub_rej),
      .late_rej_valid      (seq_pub_rej_valid),
      .late_rej_ready      (pub_seq_rej_ready),
      .late_rej            (seq_pub_rej),
      .rpt_tvalid          (rpt_tvalid),
      .rpt_tready          (rpt_tready),
      .rpt_tdata           (rpt_tdata),
      .rpt_tlast           (rpt_tlast),
      .md_tvalid           (md_tvalid),
      .md_tready           (md_tready),
      .md_tdata            (md_tdata),
      .md_tlast            (md_tlast),
      .pub_csr_report_level(pub_csr_report_level),
      .pub_csr_md_level    (pub_csr_md_level)
  );

  // CONTROL AND STATUS
  amp_csr #(
      .ReportLevelWidth(ReportLevelWidth),
      .MdLevelWidth    (MdLevelWidth)
  ) u_csr (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .init_done             (init_done_q),
      .s_awvalid             (s_axil_awvalid),
      .s_awready             (s_axil_awready),
      .s_awaddr              (s_axil_awaddr),
      .s_wvalid              (s_axil_wvalid),
      .s_wready              (s_axil_wready),
      .s_wdata               (s_axil_wdata),
      .s_wstrb               (s_axil_wstrb),
      .s_bvalid              (s_axil_bvalid),
      .s_bready              (s_axil_bready),
      .s_bresp               (s_axil_bresp),
      .s_arvalid             (s_axil_arvalid),
      .s_arready             (s_axil_arready),
      .s_araddr              (s_axil_araddr),
      .s_rvalid              (s_axil_rvalid),
      .s_rready              (s_axil_rready),
      .s_rdata               (s_axil_rdata),
      .s_rresp               (s_axil_rresp),
      .seq_cfg               (csr_seq_cfg),
      .session_wr            (csr_lane_session_wr),
      .shadow_wr             (csr_engine_shadow_wr),
      .shadow_rd_en          (csr_engine_shadow_rd_en),
      .shadow_rd_instrument  (csr_engine_shadow_rd_instrument),
      .shadow_rd_field       (csr_engine_shadow_rd_field),
      .shadow_rd_data        (engine_csr_shadow_rd_data),
      .live_rd_en            (csr_engine_live_rd_en),
      .live_rd_instrument    (csr_engine_live_rd_instrument),
      .live_rd_field         (csr_engine_live_rd_field),
      .live_rd_data          (engine_csr_live_rd_data),
      .adm_valid             (csr_seq_adm_valid),
      .adm_ready             (seq_csr_adm_ready),
      .adm                   (csr_seq_adm),
      .lane_health           (seq_csr_health),
      .lane_accept_pulse     (lane_csr_accept_pulse),
      .lane_reject_pulse     (lane_csr_reject_pulse),
      .lane_reject_reason    (lane_csr_reject_reason),
      .late_rej_valid        (seq_pub_rej_valid),
      .late_rej_ready        (pub_seq_rej_ready),
      .late_rej_reason       (seq_pub_rej.reason),
      .lane_timeout_pulse    (seq_csr_timeout_pulse),
      .lane_rejoin_pulse     (seq_csr_rejoin_pulse),
      .book_count            (engine_csr_count),
      .dir_relocated         (engine_csr_dir_relocated),
      .wheel_status          (engine_csr_wheel_status),
      .last_commit_status    (engine_csr_commit_status),
      .last_commit_instrument(engine_csr_commit_instrument),
      .bucket_shift          (engine_seq_bucket_shift),
      .instr_state           (engine_csr_instr_state),
      .cam_used              (engine_csr_cam_used),
      .live_orders           (engine_csr_live_orders),
      .egress_report_level   (pub_csr_report_level),
      .egress_md_level       (pub_csr_md_level)
  );

endmodule
