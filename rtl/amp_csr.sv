// AXI4-Lite register block: settings, shadow table, admin queue, sessions and status.
module amp_csr
  import amp_pkg::*;
  import amp_csr_pkg::*;
#(
    parameter int unsigned CounterWidth = 32,
    parameter int unsigned AdminQueueDepth = 4,
    parameter int unsigned ReportLevelWidth = 4,
    parameter int unsigned MdLevelWidth = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  init_done,
    // AXI4-Lite slave
    input  logic                                  s_awvalid,
    output logic                                  s_awready,
    input  logic           [   AxilAddrWidth-1:0] s_awaddr,
    input  logic                                  s_wvalid,
    output logic                                  s_wready,
    input  logic           [   AxilDataWidth-1:0] s_wdata,
    input  logic           [ AxilDataWidth/8-1:0] s_wstrb,
    output logic                                  s_bvalid,
    input  logic                                  s_bready,
    output logic           [                 1:0] s_bresp,
    input  logic                                  s_arvalid,
    output logic                                  s_arready,
    input  logic           [   AxilAddrWidth-1:0] s_araddr,
    output logic                                  s_rvalid,
    input  logic                                  s_rready,
    output logic           [   AxilDataWidth-1:0] s_rdata,
    output logic           [                 1:0] s_rresp,
    // settings and writes toward the units
    output seq_cfg_t                              seq_cfg,
    output session_write_t                        session_wr,
    output shadow_write_t                         shadow_wr,
    output logic                                  shadow_rd_en,
    output instr_t                                shadow_rd_instrument,
    output logic           [                 3:0] shadow_rd_field,
    input  logic           [                31:0] shadow_rd_data,
    output logic                                  live_rd_en,
    output instr_t                                live_rd_instrument,
    output logic           [                 3:0] live_rd_field,
    input  logic           [                31:0] live_rd_data,
    // admin commands toward the sequencer
    output logic                                  adm_valid,
    input  logic                                  adm_ready,
    output admin_cmd_t                            adm,
    // lane status and pulses
    input  lane_health_t                          lane_health           [      NumLanes],
    input  logic           [        NumLanes-1:0] lane_accept_pulse,
    input  logic           [        NumLanes-1:0] lane_reject_pulse,
    input  reason_e                               lane_reject_reason    [      NumLanes],
    input  logic                                  late_rej_valid,
    input  logic                                  late_rej_ready,
    input  reason_e                               late_rej_reason,
    input  logic           [        NumLanes-1:0] lane_timeout_pulse,
    input  logic           [        NumLanes-1:0] lane_rejoin_pulse,
    // engine status
    input  book_count_t                           book_count,
    input  logic                                  dir_relocated,
    input  wheel_status_t                         wheel_status,
    input  commit_status_e                        last_commit_status,
    input  instr_field_t                          last_commit_instrument,
    input  bucket_shift_t                         bucket_shift,
    input  trading_state_e                        instr_state           [NumInstruments],
    input  logic           [        NumLanes-1:0] cam_used,
    input  count_t                                live_orders,
    input  logic           [ReportLevelWidth-1:0] egress_report_level,
    input  logic           [    MdLevelWidth-1:0] egress_md_level
);

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  // 64-bit counters in register order
  localparam int unsigned WideEvent = 0;
  localparam int unsigned WideFill = 1;
  localparam int unsigned WideMassCancel = 2;
  localparam int unsigned WideDeferred = 3;
  localparam int unsigned WideFired = 4;
  localparam int unsigned WideFireLate = 5;
  localparam int unsigned WideStpCancel = 6;
  localparam int unsigned WideUncross = 7;
  localparam int unsigned WideRelocation = 8;
  localparam int unsigned WideCounters = 9;
  localparam int unsigned WideSlots = 2 ** $clog2(WideCounters);

  // 32-bit lane counters
  localparam int unsigned LaneAccept = 0;
  localparam int unsigned LaneTimeout = 1;
  localparam int unsigned LaneRejoin = 2;
  localparam int unsigned LaneCounters = 3;

  localparam word_t IdValue = 32'h414D_5048;
  localparam word_t VersionValue = 32'h0001_0000;
  localparam word_t ConfigValue = {11'd0, 5'(HandleWidth), 8'(NumInstruments), 8'(NumLanes)};
  localparam int unsigned AdminLevelWidth = $clog2(AdminQueueDepth + 1);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlaveError = 2'b10;

  // ---------------------------------------------------------------------------
  // ACCESS SEQUENCE
  // ---------------------------------------------------------------------------
  // One access at a time: a write when both AW and W wait, else a read.
  typedef enum logic [2:0] {
    AccIdle,
    AccWriteTake,
    AccWriteApply,
    AccWriteResp,
    AccReadTake,
    AccReadSelect,
    AccReadData,
    AccReadResp
  } access_state_e;

  access_state_e                       access_state;
  addr_t                               wr_addr_q;
  word_t                               wr_data_q;
  logic          [AxilDataWidth/8-1:0] wr_strb_q;
  addr_t                               rd_addr_q;
  logic                                write_error;
  logic                                read_error;
  word_t                               read_value;
  logic                                read_from_shadow;
  logic                                read_from_live;
  word_t                               read_value_q;
  logic                                read_error_q;
  logic                                read_from_shadow_q;
  logic                                read_from_live_q;
  logic          [                1:0] bresp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state <= AccIdle;
    end else begin
      case (access_state)
        AccIdle: begin
          if (init_done && s_awvalid && s_wvalid) begin
            access_state <= AccWriteTake;
          end else if (init_done && s_arvalid) begin
            access_state <= AccReadTake;
          end
        end
        AccWriteTake:  access_state <= AccWriteApply;
        AccWriteApply: access_state <= AccWriteResp;
        AccWriteResp:  if (s_bready) access_state <= AccIdle;
        AccReadTake:   access_state <= AccReadSelect;
        AccReadSelect: access_state <= AccReadData;
        AccReadData:   access_state <= AccReadResp;
        AccReadResp:   if (s_rready) access_state <= AccIdle;
        default:       access_state <= AccIdle;
      endcase
    end
  end

  assign s_awready = access_state == AccWriteTake;
  assign s_wready  = access_state == AccWriteTake;
  assign s_arready = access_state == AccReadTake;
  assign s_bvalid  = access_state == AccWriteResp;
  assign s_rvalid  = access_state == AccReadResp;
  assign s_bresp   = bresp_q;

  always_ff @(posedge clk) begin
    if (access_state == AccWriteTake) begin
      wr_addr_q <= s_awaddr;
      wr_data_q <= s_wdata;
      wr_strb_q <= s_wstrb;
    end
  end

  always_ff @(posedge clk) begin
    if (access_state == AccReadTake) begin
      rd_addr_q <= s_araddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bresp_q <= RespOkay;
    end else if (access_state == AccWriteApply) begin
      bresp_q <= write_error ? RespSlaveError : RespOkay;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------------
  instr_t                           instr_select;
  admin_cmd_t                       admin_fields;
  logic                             admin_in_ready;
  logic       [AdminLevelWidth-1:0] admin_level;
  lane_t                            session_lane;
  session_t                         session_index;
  logic                             session_enable;
  account_t                         session_account;
  logic                             counter_clear;

  amp_csr_write #(
      .AdminQueueDepth(AdminQueueDepth)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_apply    (access_state == AccWriteApply),
      .wr_addr        (wr_addr_q),
      .wr_data        (wr_data_q),
      .wr_strb        (wr_strb_q),
      .write_error    (write_error),
      .seq_cfg        (seq_cfg),
      .session_wr     (session_wr),
      .shadow_wr      (shadow_wr),
      .counter_clear  (counter_clear),
      .adm_valid      (adm_valid),
      .adm_ready      (adm_ready),
      .adm            (adm),
      .instr_select   (instr_select),
      .admin_fields   (admin_fields),
      .admin_in_ready (admin_in_ready),
      .admin_level    (admin_level),
      .session_lane   (session_lane),
      .session_index  (session_index),
      .session_enable (session_enable),
      .session_account(session_account)
  );

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  logic [CounterWidth-1:0] reject_count[NumReasonCounters];
  logic [WideCounters-1:0] wide_pulse;
  logic [            63:0] wide_count  [     WideCounters];
  logic [    NumLanes-1:0] lane_pulse  [     LaneCounters];
  logic [            31:0] lane_count  [     LaneCounters] [NumLanes];

  assign wide_pulse[WideEvent] = book_count.event_done;
  assign wide_pulse[WideFill] = book_count.fill;
  assign wide_pulse[WideMassCancel] = book_count.mass_cancel;
  assign wide_pulse[WideDeferred] = book_count.deferred;
  assign wide_pulse[WideFired] = book_count.fired;
  assign wide_pulse[WideFireLate] = book_count.fire_late;
  assign wide_pulse[WideStpCancel] = book_count.stp_cancel;
  assign wide_pulse[WideUncross] = book_count.uncross;
  assign wide_pulse[WideRelocation] = dir_relocated;

  assign lane_pulse[LaneAccept] = lane_accept_pulse;
  assign lane_pulse[LaneTimeout] = lane_timeout_pulse;
  assign lane_pulse[LaneRejoin] = lane_rejoin_pulse;

  amp_csr_counters #(
      .CounterWidth(CounterWidth),
      .WideCounters(WideCounters),
      .LaneCounters(LaneCounters)
  ) u_counters (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (counter_clear),
      .lane_reject_pulse (lane_reject_pulse),
      .lane_reject_reason(lane_reject_reason),
      .late_reject_pulse (late_rej_valid && late_rej_ready),
      .late_reject_reason(late_rej_reason),
      .book_reject_pulse (book_count.reject),
      .book_reject_reason(book_count.reason),
      .wide_pulse        (wide_pulse),
      .lane_pulse        (lane_pulse),
      .reject_count      (reject_count),
      .wide_count        (wide_count),
      .lane_count        (lane_count)
  );

  // ---------------------------------------------------------------------------
  // READ SELECT
  // ---------------------------------------------------------------------------
  logic lane_region;
  logic lane_event_region;
  logic reject_region;
  logic shadow_region;
  logic live_region;
  logic wide_region;
  lane_t read_lane;
  lane_t read_event_lane;
  logic [3:0] read_shadow_word;
  logic [3:0] read_live_word;
  logic [$clog2(WideCounters)-1:0] read_wide;
  word_t wide_low_word[WideSlots];
  word_t wide_high_word[WideSlots];
  word_t wide_high_q[WideCounters];  // high words latched by a low-word read
  word_t watermark_high_q[NumLanes];

  assign lane_region = rd_addr_q >= AddrLaneHealthBase &&
      rd_addr_q < AddrLaneHealthBase + addr_t'(16 * NumLanes);
  assign lane_event_region = rd_addr_q >= AddrLaneEventBase &&
      rd_addr_q < AddrLaneEventBase + addr_t'(8 * NumLanes);
  assign reject_region = rd_addr_q >= AddrRejectCountBase &&
      rd_addr_q < AddrRejectCountBase + addr_t'(4 * NumReasonCounters);
  assign shadow_region = rd_addr_q >= AddrShadowBase &&
      rd_addr_q < AddrShadowBase + addr_t'(4 * ShadowWords);
  assign live_region = rd_addr_q >= AddrLiveBase &&
      rd_addr_q < AddrLiveBase + addr_t'(4 * LiveWords);
  assign wide_region = rd_addr_q >= AddrWideCountBase &&
      rd_addr_q < AddrWideCountBase + addr_t'(8 * WideCounters);
  assign read_lane = lane_t'(rd_addr_q[AxilAddrWidth-1:4]);
  assign read_event_lane = lane_t'(rd_addr_q[AxilAddrWidth-1:3]);
  assign read_shadow_word = 4'((rd_addr_q - AddrShadowBase) >> 2);
  assign read_live_word = 4'((rd_addr_q - AddrLiveBase) >> 2);
  assign read_wide = ($clog2(WideCounters))'((rd_addr_q - AddrWideCountBase) >> 3);

  // The words are padded to a power of two, so the read index never passes the end.
  for (genvar slot = 0; slot < WideSlots; slot++) begin : g_wide_word
    if (slot < WideCounters) begin : g_counter
      assign wide_low_word[slot]  = wide_count[slot][31:0];
      assign wide_high_word[slot] = wide_high_q[slot];
    end else begin : g_pad
      assign wide_low_word[slot]  = '0;
      assign wide_high_word[slot] = '0;
    end
  end

  always_comb begin
    read_value       = '0;
    read_error       = 1'b0;
    read_from_shadow = 1'b0;
    read_from_live   = 1'b0;
    if (rd_addr_q[1:0] != 2'b00) begin
      read_error = 1'b1;
    end else if (shadow_region) begin
      read_from_shadow = 1'b1;
    end else if (live_region) begin
      read_from_live = 1'b1;
    end else if (lane_region) begin
      case (rd_addr_q[3:2])
        2'd0:
        read_value = word_t'({lane_health[read_lane].level, 7'd0, lane_health[read_lane].live});
        2'd1: read_value = lane_health[read_lane].watermark[31:0];
        2'd2: read_value = watermark_high_q[read_lane];
        default: read_value = lane_count[LaneAccept][read_lane];
      endcase
    end else if (lane_event_region) begin
      read_value = rd_addr_q[2] ? lane_count[LaneRejoin][read_event_lane]
          : lane_count[LaneTimeout][read_event_lane];
    end else if (wide_region) begin
      read_value = rd_addr_q[2] ? wide_high_word[read_wide] : wide_low_word[read_wide];
    end else if (reject_region) begin
      read_value = word_t'(reject_count[rd_addr_q[$clog2(NumReasonCounters)+1:2]]);
    end else begin
      case (rd_addr_q)
        AddrId: read_value = IdValue;
        AddrVersion: read_value = VersionValue;
        AddrConfig: read_value = ConfigValue;
        AddrStatus: read_value = word_t'({cam_used, 3'd0, bucket_shift, 7'd0, init_done});
        AddrLiveOrders: read_value = word_t'(live_orders);
        AddrEgressStatus: read_value = word_t'({egress_md_level, 4'd0, egress_report_level});
        AddrWheelStatus: read_value = word_t'(wheel_status.count);
        AddrWheelHighWater: read_value = word_t'(wheel_status.high_water);
        AddrHoldWindow: read_value = word_t'(seq_cfg.hold_window);
        AddrSkewBound: read_value = word_t'(seq_cfg.skew_bound);
        AddrLaneTimeout: read_value = word_t'(seq_cfg.lane_timeout);
        AddrCancelOnDisconnect: read_value = word_t'(seq_cfg.cancel_on_disconnect);
        AddrLaneEnable: read_value = word_t'(seq_cfg.lane_enable);
        AddrInstrSelect: read_value = word_t'(instr_select);
        AddrCommitStatus: read_value = word_t'({last_commit_instrument, last_commit_status});
        AddrShadowBase + addr_t'(4 * StateWord): read_value = word_t'(instr_state[instr_select]);
        AddrAdminCommand: read_value = {admin_fields.tag, 12'd0, admin_fields.op};
        AddrAdminTarget:
        read_value = {6'd0, admin_fields.session, 5'd0, admin_fields.lane, admin_fields.instrument};
        AddrAdminArgument:
        read_value = {
          11'd0,
          admin_fields.shift,
          7'd0,
          admin_fields.cancel,
          3'd0,
          admin_fields.purge,
          2'd0,
          admin_fields.state
        };
        AddrAdminDoorbell: read_value = '0;
        AddrAdminQueue: read_value = word_t'({!admin_in_ready, 8'(admin_level)});
        AddrSessionLane: read_value = word_t'(session_lane);
        AddrSessionIndex: read_value = word_t'(session_index);
        AddrSessionData: read_value = word_t'({session_enable, session_account});
        AddrSessionDoorbell: read_value = '0;
        AddrCounterClear: read_value = '0;
        default: read_error = 1'b1;
      endcase
    end
  end

  // TABLE READS
  // The tables are read in the select cycle, together with every other register, so a commit
  // that writes the live entry in that cycle is not seen.
  assign shadow_rd_en         = access_state == AccReadSelect && read_from_shadow && !read_error;
  assign shadow_rd_instrument = instr_select;
  assign shadow_rd_field      = read_shadow_word;
  assign live_rd_en           = access_state == AccReadSelect && read_from_live && !read_error;
  assign live_rd_instrument   = instr_select;
  assign live_rd_field        = read_live_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_value_q       <= '0;
      read_error_q       <= 1'b0;
      read_from_shadow_q <= 1'b0;
      read_from_live_q   <= 1'b0;
    end else if (access_state == AccReadSelect) begin
      read_value_q       <= read_value;
      read_error_q       <= read_error;
      read_from_shadow_q <= read_from_shadow;
      read_from_live_q   <= read_from_live;
    end
  end

  // HIGH-WORD LATCHES
  for (genvar counter = 0; counter < WideCounters; counter++) begin : g_wide_latch
    logic low_read;

    assign low_read = access_state == AccReadSelect && wide_region && read_wide == ($clog2(
        WideCounters
    ))'(counter) && !rd_addr_q[2];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wide_high_q[counter] <= '0;
      end else if (low_read) begin
        wide_high_q[counter] <= wide_count[counter][63:32];
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_watermark_latch
    logic low_read;

    assign low_read = access_state == AccReadSelect && lane_region &&
        read_lane == lane_t'(lane) && rd_addr_q[3:0] == 4'h4;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watermark_high_q[lane] <= '0;
      end else if (low_read) begin
        watermark_high_q[lane] <= lane_health[lane].watermark[63:32];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ RESPONSE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_rdata <= '0;
      s_rresp <= RespOkay;
    end else if (access_state == AccReadData) begin
      if (read_from_shadow_q) s_rdata <= shadow_rd_data;
      else if (read_from_live_q) s_rdata <= live_rd_data;
      else s_rdata <= read_value_q;
      s_rresp <= read_error_q ? RespSlaveError : RespOkay;
    end
  end

endmodule
