// Write side of the register block: decode, settings, shadow writes, admin queue and sessions.
module amp_csr_write
  import amp_pkg::*;
  import amp_csr_pkg::*;
#(
    parameter int unsigned AdminQueueDepth = 4,
    parameter int unsigned AdminLevelWidth = $clog2(AdminQueueDepth + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 write_apply,
    input  addr_t                                wr_addr,
    input  word_t                                wr_data,
    input  logic           [AxilDataWidth/8-1:0] wr_strb,
    output logic                                 write_error,
    // settings and writes toward the units
    output seq_cfg_t                             seq_cfg,
    output session_write_t                       session_wr,
    output shadow_write_t                        shadow_wr,
    output logic                                 counter_clear,
    // admin commands toward the sequencer
    output logic                                 adm_valid,
    input  logic                                 adm_ready,
    output admin_cmd_t                           adm,
    // register values for the read side
    output instr_t                               instr_select,
    output admin_cmd_t                           admin_fields,
    output logic                                 admin_in_ready,
    output logic           [AdminLevelWidth-1:0] admin_level,
    output lane_t                                session_lane,
    output session_t                             session_index,
    output logic                                 session_enable,
    output account_t                             session_account
);

  localparam logic [HoldWindowWidth-1:0] HoldWindowReset = HoldWindowWidth'(64);
  localparam logic [SkewWidth-1:0] SkewBoundReset = SkewWidth'(1_000_000);
  localparam logic [TimeoutWidth-1:0] LaneTimeoutReset = TimeoutWidth'(4_000);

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

  assign seq_cfg.hold_window          = hold_window_q;
  assign seq_cfg.skew_bound           = skew_bound_q;
  assign seq_cfg.lane_timeout         = lane_timeout_q;
  assign seq_cfg.cancel_on_disconnect = cancel_on_disconnect_q;
  assign seq_cfg.lane_enable          = lane_enable_q;

  // READBACK
  assign instr_select                 = instr_select_q;
  assign admin_fields                 = admin_fields_q;
  assign session_lane                 = session_lane_q;
  assign session_index                = session_index_q;
  assign session_enable               = session_enable_q;
  assign session_account              = session_account_q;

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

  write_target_e       write_target;
  logic                write_value_bad;
  logic                write_commit;
  logic                admin_push;
  logic          [3:0] shadow_word;

  assign shadow_word = 4'((wr_addr - AddrShadowBase) >> 2);

  always_comb begin
    write_target    = WrNone;
    write_value_bad = 1'b0;
    case (wr_addr)
      AddrHoldWindow: begin
        write_target    = WrHoldWindow;
        write_value_bad = wr_data < word_t'(HoldWindowMin) || wr_data > word_t'(HoldWindowMax);
      end
      AddrSkewBound:   write_target = WrSkewBound;
      AddrLaneTimeout: write_target = WrLaneTimeout;
      AddrCancelOnDisconnect: begin
        write_target    = WrCancelOnDisconnect;
        write_value_bad = (wr_data >> NumLanes) != '0;
      end
      AddrLaneEnable: begin
        write_target    = WrLaneEnable;
        write_value_bad = (wr_data >> NumLanes) != '0;
      end
      AddrInstrSelect: begin
        write_target    = WrInstrSelect;
        write_value_bad = wr_data >= word_t'(NumInstruments);
      end
      AddrAdminCommand: begin
        write_target    = WrAdminCommand;
        write_value_bad = wr_data[15:4] != '0 || wr_data[3:0] > 4'(ADM_BUCKET_SHIFT);
      end
      AddrAdminTarget: begin
        write_target = WrAdminTarget;
        write_value_bad = wr_data[15:11] != '0 || wr_data[31:26] != '0 ||
            word_t'(wr_data[10:8]) >= word_t'(NumLanes) ||
            word_t'(wr_data[25:16]) >= word_t'(SessionsPerLane);
      end
      AddrAdminArgument: begin
        write_target = WrAdminArgument;
        write_value_bad = wr_data[3:2] != '0 || wr_data[7:5] != '0 ||
            wr_data[15:9] != '0 || wr_data[31:21] != '0;
      end
      AddrAdminDoorbell: begin
        write_target    = WrAdminDoorbell;
        write_value_bad = wr_data[31:1] != '0 || (wr_data[0] && !admin_in_ready);
      end
      AddrSessionLane: begin
        write_target    = WrSessionLane;
        write_value_bad = wr_data >= word_t'(NumLanes);
      end
      AddrSessionIndex: begin
        write_target    = WrSessionIndex;
        write_value_bad = wr_data >= word_t'(SessionsPerLane);
      end
      AddrSessionData: begin
        write_target    = WrSessionData;
        write_value_bad = wr_data[31:17] != '0;
      end
      AddrSessionDoorbell: begin
        write_target    = WrSessionDoorbell;
        write_value_bad = wr_data[31:1] != '0;
      end
      AddrCounterClear: begin
        write_target    = WrCounterClear;
        write_value_bad = wr_data[31:1] != '0;
      end
      default: begin
        if (wr_addr >= AddrShadowBase && wr_addr < AddrShadowBase + addr_t'(4 * ShadowWords) &&
            wr_addr[1:0] == 2'b00) begin
          write_target = WrShadow;
          // modes word: mrt_mode in bits 1:0 (0 to 2), stp_mode in bits 5:4
          if (shadow_word == 4'd7) begin
            write_value_bad = wr_data[31:6] != '0 || wr_data[3:2] != '0 || wr_data[1:0] == 2'b11;
          end
        end
      end
    endcase
  end

  assign write_error  = write_target == WrNone || wr_strb != '1 || write_value_bad;
  assign write_commit = write_apply && !write_error;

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
        WrHoldWindow:         hold_window_q <= wr_data[HoldWindowWidth-1:0];
        WrSkewBound:          skew_bound_q <= wr_data[SkewWidth-1:0];
        WrLaneTimeout:        lane_timeout_q <= wr_data[TimeoutWidth-1:0];
        WrCancelOnDisconnect: cancel_on_disconnect_q <= wr_data[NumLanes-1:0];
        WrLaneEnable:         lane_enable_q <= wr_data[NumLanes-1:0];
        default:              ;
      endcase
    end
  end

  // INSTRUMENT SHADOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instr_select_q <= '0;
    end else if (write_commit && write_target == WrInstrSelect) begin
      instr_select_q <= instr_t'(wr_data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr <= '0;
    end else begin
      shadow_wr.valid      <= write_commit && write_target == WrShadow;
      shadow_wr.instrument <= instr_select_q;
      shadow_wr.field      <= shadow_word;
      shadow_wr.data       <= wr_data;
    end
  end

  // ADMIN COMMAND FIELDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_fields_q <= '0;
    end else if (write_commit) begin
      case (write_target)
        WrAdminCommand: begin
          admin_fields_q.op  <= admin_op_e'(wr_data[3:0]);
          admin_fields_q.tag <= wr_data[31:16];
        end
        WrAdminTarget: begin
          admin_fields_q.instrument <= wr_data[7:0];
          admin_fields_q.lane       <= wr_data[10:8];
          admin_fields_q.session    <= wr_data[25:16];
        end
        WrAdminArgument: begin
          admin_fields_q.state  <= trading_state_e'(wr_data[1:0]);
          admin_fields_q.purge  <= wr_data[4];
          admin_fields_q.cancel <= wr_data[8];
          admin_fields_q.shift  <= wr_data[20:16];
        end
        default: ;
      endcase
    end
  end

  // The queue holds a copy of the fields, so later field writes never change a queued command.
  // A doorbell that meets a full queue is refused even when the sequencer takes a command in
  // the same cycle.
  assign admin_push = write_commit && write_target == WrAdminDoorbell && wr_data[0];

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
        WrSessionLane: session_lane_q <= lane_t'(wr_data);
        WrSessionIndex: session_index_q <= session_t'(wr_data);
        WrSessionData: begin
          session_account_q <= wr_data[15:0];
          session_enable_q  <= wr_data[16];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_wr <= '0;
    end else begin
      session_wr.valid   <= write_commit && write_target == WrSessionDoorbell && wr_data[0];
      session_wr.lane    <= session_lane_q;
      session_wr.session <= session_index_q;
      session_wr.enable  <= session_enable_q;
      session_wr.account <= session_account_q;
    end
  end

  assign counter_clear = write_commit && write_target == WrCounterClear && wr_data[0];

endmodule
