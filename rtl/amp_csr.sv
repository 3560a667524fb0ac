// AXI4-Lite register block: settings, shadow table, admin queue, sessions and status.
module amp_csr
  import amp_pkg::*;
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
    input  instr_t                                last_commit_instrument,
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
  typedef logic [AxilAddrWidth-1:0] addr_t;
  typedef logic [AxilDataWidth-1:0] word_t;

  localparam addr_t AddrId = 16'h0000;
  localparam addr_t AddrVersion = 16'h0004;
  localparam addr_t AddrConfig = 16'h0008;
  localparam addr_t AddrStatus = 16'h0010;
  localparam addr_t AddrLiveOrders = 16'h0014;
  localparam addr_t AddrEgressStatus = 16'h0018;
  localparam addr_t AddrWheelStatus = 16'h001C;
  localparam addr_t AddrWheelHighWater = 16'h0020;
  localparam addr_t AddrHoldWindow = 16'h0100;
  localparam addr_t AddrSkewBound = 16'h0104;
  localparam addr_t AddrLaneTimeout = 16'h0108;
  localparam addr_t AddrCancelOnDisconnect = 16'h010C;
  localparam addr_t AddrLaneEnable = 16'h0110;
  localparam addr_t AddrInstrSelect = 16'h0200;
  localparam addr_t AddrCommitStatus = 16'h0204;
  localparam addr_t AddrShadowBase = 16'h0220;  // words 0 to 8
  localparam addr_t AddrLiveBase = 16'h0260;  // words 0 to 7
  localparam addr_t AddrAdminCommand = 16'h0300;
  localparam addr_t AddrAdminTarget = 16'h0304;
  localparam addr_t AddrAdminArgument = 16'h0308;
  localparam addr_t AddrAdminDoorbell = 16'h030C;
  localparam addr_t AddrAdminQueue = 16'h0310;
  localparam addr_t AddrSessionLane = 16'h0400;
  localparam addr_t AddrSessionIndex = 16'h0404;
  localparam addr_t AddrSessionData = 16'h0408;
  localparam addr_t AddrSessionDoorbell = 16'h040C;
  localparam addr_t AddrCounterClear = 16'h0500;
  localparam addr_t AddrWideCountBase = 16'h0510;  // low and high word per counter
  localparam addr_t AddrLaneHealthBase = 16'h0600;  // 16 bytes per lane
  localparam addr_t AddrLaneEventBase = 16'h0700;  // 8 bytes per lane
  localparam addr_t AddrRejectCountBase = 16'h0800;  // one word per reason code

  localparam int unsigned ShadowWords = 8;  // words 0 to 7 live in the instrument control
  localparam int unsigned StateWord = 8;
  localparam int unsigned LiveWords = 8;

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
  localparam logic [HoldWindowWidth-1:0] HoldWindowReset = HoldWindowWidth'(64);
  localparam logic [SkewWidth-1:0] SkewBoundReset = SkewWidth'(1_000_000);
  localparam logic [TimeoutWidth-1:0] LaneTimeoutReset = TimeoutWidth'(4_000);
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
  // REGISTERS
  // ---------------------------------------------------------------------------
  logic [HoldWindowWidth-1:0] hold_window_q;
  logic [SkewWidth-1:0] skew_bound_q;
  logic [TimeoutWidth-1:0] lane_timeout_q;
  logic [NumLanes-1:0] cancel_on_disconnect_q;
  logic [NumLanes-1:0] lane_enable_q;
  instr_t instr_select_q;
  admin_cmd_t admin_fields_q;  // fields of the next doorbell
  lane_t session_lane_q;
  session_t session_index_q;
  logic session_enable_q;
  account_t session_account_q;
  word_t wide_high_q[WideCounters];  // high words latched by a low-word read
  word_t watermark_high_q[NumLanes];

  assign seq_cfg.hold_window          = hold_window_q;
  assign seq_cfg.skew_bound           = skew_bound_q;
  assign seq_cfg.lane_timeout         = lane_timeout_q;
  assign seq_cfg.cancel_on_disconnect = cancel_on_disconnect_q;
  assign seq_cfg.lane_enable          = lane_enable_q;

  // ---------------------------------------------------------------------------
  // WRITE DECODE
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    WrNone,
    WrHoldWindow,
    WrSkewBound,
    WrLaneTimeout,
    WrCancelOnDisconnect,
    WrLaneEnable,
    WrInstrSelect,
    WrShadow,
    WrAdminCommand,
    WrAdminTarget,
    WrAdminArgument,
    WrAdminDoorbell,
    WrSessionLane,
    WrSessionIndex,
    WrSessionData,
    WrSessionDoorbell,
    WrCounterClear
  } write_target_e;

  write_target_e                       write_target;
  logic                                write_value_bad;
  logic                                write_commit;
  logic                                admin_in_ready;
  logic                                admin_push;
  logic          [AdminLevelWidth-1:0] admin_level;
  logic                                counter_clear;
  logic          [                3:0] shadow_word;

  assign shadow_word = 4'((wr_addr_q - AddrShadowBase) >> 2);

  always_comb begin
    write_target    = WrNone;
    write_value_bad = 1'b0;
    case (wr_addr_q)
      AddrHoldWindow: begin
        write_target    = WrHoldWindow;
        write_value_bad = wr_data_q < word_t'(HoldWindowMin) || wr_data_q > word_t'(HoldWindowMax);
      end
      AddrSkewBound:   write_target = WrSkewBound;
      AddrLaneTimeout: write_target = WrLaneTimeout;
      AddrCancelOnDisconnect: begin
        write_target    = WrCancelOnDisconnect;
        write_value_bad = (wr_data_q >> NumLanes) != '0;
      end
      AddrLaneEnable: begin
        write_target    = WrLaneEnable;
        write_value_bad = (wr_data_q >> NumLanes) != '0;
      end
      AddrInstrSelect: begin
        write_target    = WrInstrSelect;
        write_value_bad = wr_data_q >= word_t'(NumInstruments);
      end
      AddrAdminCommand: begin
        write_target    = WrAdminCommand;
        write_value_bad = wr_data_q[15:4] != '0 || wr_data_q[3:0] > 4'(ADM_BUCKET_SHIFT);
      end
      AddrAdminTarget: begin
        write_target = WrAdminTarget;
        write_value_bad = wr_data_q[15:11] != '0 || wr_data_q[31:26] != '0 ||
            word_t'(wr_data_q[10:8]) >= word_t'(NumLanes) ||
            word_t'(wr_data_q[25:16]) >= word_t'(SessionsPerLane);
      end
      AddrAdminArgument: begin
        write_target = WrAdminArgument;
        write_value_bad = wr_data_q[3:2] != '0 || wr_data_q[7:5] != '0 ||
            wr_data_q[15:9] != '0 || wr_data_q[31:21] != '0;
      end
      AddrAdminDoorbell: begin
        write_target    = WrAdminDoorbell;
        write_value_bad = wr_data_q[31:1] != '0 || (wr_data_q[0] && !admin_in_ready);
      end
      AddrSessionLane: begin
        write_target    = WrSessionLane;
        write_value_bad = wr_data_q >= word_t'(NumLanes);
      end
      AddrSessionIndex: begin
        write_target    = WrSessionIndex;
        write_value_bad = wr_data_q >= word_t'(SessionsPerLane);
      end
      AddrSessionData: begin
        write_target    = WrSessionData;
        write_value_bad = wr_data_q[31:17] != '0;
      end
      AddrSessionDoorbell: begin
        write_target    = WrSessionDoorbell;
        write_value_bad = wr_data_q[31:1] != '0;
      end
      AddrCounterClear: begin
        write_target    = WrCounterClear;
        write_value_bad = wr_data_q[31:1] != '0;
      end
      default: begin
        if (wr_addr_q >= AddrShadowBase && wr_addr_q < AddrShadowBase + addr_t'(4 * ShadowWords) &&
            wr_addr_q[1:0] == 2'b00) begin
          write_target = WrShadow;
          // modes word: mrt_mode in bits 1:0 (0 to 2), stp_mode in bits 5:4
          if (shadow_word == 4'd7) begin
            write_value_bad = wr_data_q[31:6] != '0 || wr_data_q[3:2] != '0 ||
                wr_data_q[1:0] == 2'b11;
          end
        end
      end
    endcase
  end

  assign write_error  = write_target == WrNone || wr_strb_q != '1 || write_value_bad;
  assign write_commit = access_state == AccWriteApply && !write_error;

  // SETTINGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_window_q          <= HoldWindowReset;
      skew_bound_q           <= SkewBoundReset;
      lane_timeout_q         <= LaneTimeoutReset;
      cancel_on_disconnect_q <= '0;
      lane_enable_q          <= '1;
    end else if (write_commit) begin
      case (write_target)
        WrHoldWindow:         hold_window_q <= wr_data_q[HoldWindowWidth-1:0];
        WrSkewBound:          skew_bound_q <= wr_data_q[SkewWidth-1:0];
        WrLaneTimeout:        lane_timeout_q <= wr_data_q[TimeoutWidth-1:0];
        WrCancelOnDisconnect: cancel_on_disconnect_q <= wr_data_q[NumLanes-1:0];
        WrLaneEnable:         lane_enable_q <= wr_data_q[NumLanes-1:0];
        default:              ;
      endcase
    end
  end

  // INSTRUMENT SHADOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instr_select_q <= '0;
    end else if (write_commit && write_target == WrInstrSelect) begin
      instr_select_q <= instr_t'(wr_data_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr <= '0;
    end else begin
      shadow_wr.valid      <= write_commit && write_target == WrShadow;
      shadow_wr.instrument <= instr_select_q;
      shadow_wr.field      <= shadow_word;
      shadow_wr.data       <= wr_data_q;
    end
  end

  // ADMIN COMMAND FIELDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_fields_q <= '0;
    end else if (write_commit) begin
      case (write_target)
        WrAdminCommand: begin
          admin_fields_q.op  <= admin_op_e'(wr_data_q[3:0]);
          admin_fields_q.tag <= wr_data_q[31:16];
        end
        WrAdminTarget: begin
          admin_fields_q.instrument <= wr_data_q[7:0];
          admin_fields_q.lane       <= wr_data_q[10:8];
          admin_fields_q.session    <= wr_data_q[25:16];
        end
        WrAdminArgument: begin
          admin_fields_q.state  <= trading_state_e'(wr_data_q[1:0]);
          admin_fields_q.purge  <= wr_data_q[4];
          admin_fields_q.cancel <= wr_data_q[8];
          admin_fields_q.shift  <= wr_data_q[20:16];
        end
        default: ;
      endcase
    end
  end

  // The queue holds a copy of the fields, so later field writes never change a queued command.
  // A doorbell that meets a full queue is refused even when the sequencer takes a command in
  // the same cycle.
  assign admin_push = write_commit && write_target == WrAdminDoorbell && wr_data_q[0];

  amp_fifo #(
      .Width($bits(admin_cmd_t)),
      .Depth(AdminQueueDepth)
  ) u_admin_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (admin_push),
      .in_ready (admin_in_ready),
      .in_data  (admin_fields_q),
      .out_valid(adm_valid),
      .out_ready(adm_ready),
      .out_data (adm),
      .count    (admin_level)
  );

  // LANE SESSION TABLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_lane_q    <= '0;
      session_index_q   <= '0;
      session_enable_q  <= 1'b0;
      session_account_q <= '0;
    end else if (write_commit) begin
      case (write_target)
        WrSessionLane: session_lane_q <= lane_t'(wr_data_q);
        WrSessionIndex: session_index_q <= session_t'(wr_data_q);
        WrSessionData: begin
          session_account_q <= wr_data_q[15:0];
          session_enable_q  <= wr_data_q[16];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_wr <= '0;
    end else begin
      session_wr.valid   <= write_commit && write_target == WrSessionDoorbell && wr_data_q[0];
      session_wr.lane    <= session_lane_q;
      session_wr.session <= session_index_q;
      session_wr.enable  <= session_enable_q;
      session_wr.account <= session_account_q;
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  logic [CounterWidth-1:0] reject_count[NumReasonCounters];
  logic [WideCounters-1:0] wide_pulse;
  logic [            63:0] wide_count  [     WideCounters];
  logic [    NumLanes-1:0] lane_pulse  [     LaneCounters];
  logic [            31:0] lane_count  [     LaneCounters] [NumLanes];

  assign counter_clear = write_commit && write_target == WrCounterClear && wr_data_q[0];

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
        AddrHoldWindow: read_value = word_t'(hold_window_q);
        AddrSkewBound: read_value = word_t'(skew_bound_q);
        AddrLaneTimeout: read_value = word_t'(lane_timeout_q);
        AddrCancelOnDisconnect: read_value = word_t'(cancel_on_disconnect_q);
        AddrLaneEnable: read_value = word_t'(lane_enable_q);
        AddrInstrSelect: read_value = word_t'(instr_select_q);
        AddrCommitStatus: read_value = word_t'({last_commit_instrument, last_commit_status});
        AddrShadowBase + addr_t'(4 * StateWord): read_value = word_t'(instr_state[instr_select_q]);
        AddrAdminCommand: read_value = {admin_fields_q.tag, 12'd0, admin_fields_q.op};
        AddrAdminTarget:
        read_value = {
          6'd0, admin_fields_q.session, 5'd0, admin_fields_q.lane, admin_fields_q.instrument
        };
        AddrAdminArgument:
        read_value = {
          11'd0,
          admin_fields_q.shift,
          7'd0,
          admin_fields_q.cancel,
          3'd0,
          admin_fields_q.purge,
          2'd0,
          admin_fields_q.state
        };
        AddrAdminDoorbell: read_value = '0;
        AddrAdminQueue: read_value = word_t'({!admin_in_ready, 8'(admin_level)});
        AddrSessionLane: read_value = word_t'(session_lane_q);
        AddrSessionIndex: read_value = word_t'(session_index_q);
        AddrSessionData: read_value = word_t'({session_enable_q, session_account_q});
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
  assign shadow_rd_instrument = instr_select_q;
  assign shadow_rd_field      = read_shadow_word;
  assign live_rd_en           = access_state == AccReadSelect && read_from_live && !read_error;
  assign live_rd_instrument   = instr_select_q;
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
