// Register offsets and field packing, as the C register header gives them.
localparam logic [AxilAddrWidth-1:0] RegId = 16'h0000;
localparam logic [AxilAddrWidth-1:0] RegConfig = 16'h0008;
localparam logic [AxilAddrWidth-1:0] RegStatus = 16'h0010;
localparam logic [AxilAddrWidth-1:0] RegLiveOrders = 16'h0014;
localparam logic [AxilAddrWidth-1:0] RegWheelStatus = 16'h001C;
localparam logic [AxilAddrWidth-1:0] RegWheelHighWater = 16'h0020;
localparam logic [AxilAddrWidth-1:0] RegHoldWindow = 16'h0100;
localparam logic [AxilAddrWidth-1:0] RegSkewBound = 16'h0104;
localparam logic [AxilAddrWidth-1:0] RegLaneTimeout = 16'h0108;
localparam logic [AxilAddrWidth-1:0] RegLaneEnable = 16'h0110;
localparam logic [AxilAddrWidth-1:0] RegCancelOnDisconnect = 16'h010C;
localparam logic [AxilAddrWidth-1:0] RegInstrSelect = 16'h0200;
localparam logic [AxilAddrWidth-1:0] RegCommitStatus = 16'h0204;
localparam logic [AxilAddrWidth-1:0] RegShadowBase = 16'h0220;
localparam logic [AxilAddrWidth-1:0] RegShadowState = 16'h0240;
localparam logic [AxilAddrWidth-1:0] RegLiveBase = 16'h0260;
localparam logic [AxilAddrWidth-1:0] RegAdminCommand = 16'h0300;
localparam logic [AxilAddrWidth-1:0] RegAdminTarget = 16'h0304;
localparam logic [AxilAddrWidth-1:0] RegAdminArgument = 16'h0308;
localparam logic [AxilAddrWidth-1:0] RegAdminDoorbell = 16'h030C;
localparam logic [AxilAddrWidth-1:0] RegAdminQueue = 16'h0310;
localparam logic [AxilAddrWidth-1:0] RegSessionLane = 16'h0400;
localparam logic [AxilAddrWidth-1:0] RegSessionIndex = 16'h0404;
localparam logic [AxilAddrWidth-1:0] RegSessionData = 16'h0408;
localparam logic [AxilAddrWidth-1:0] RegSessionDoorbell = 16'h040C;
localparam logic [AxilAddrWidth-1:0] RegCounterClear = 16'h0500;
localparam logic [AxilAddrWidth-1:0] RegEventCountLow = 16'h0510;
localparam logic [AxilAddrWidth-1:0] RegFillCountLow = 16'h0518;
localparam logic [AxilAddrWidth-1:0] RegMassCancelCountLow = 16'h0520;
localparam logic [AxilAddrWidth-1:0] RegDeferredCountLow = 16'h0528;
localparam logic [AxilAddrWidth-1:0] RegFiredCountLow = 16'h0530;
localparam logic [AxilAddrWidth-1:0] RegFireLateCountLow = 16'h0538;
localparam logic [AxilAddrWidth-1:0] RegStpCancelCountLow = 16'h0540;
localparam logic [AxilAddrWidth-1:0] RegFillCountHigh = 16'h051C;
localparam logic [AxilAddrWidth-1:0] RegRejectCountBase = 16'h0800;
localparam logic [AxilAddrWidth-1:0] RegLaneHealthBase = 16'h0600;
localparam logic [AxilAddrWidth-1:0] RegLaneEventBase = 16'h0700;

localparam logic [31:0] IdValue = 32'h414D_5048;
localparam longint unsigned SkewBoundReset = 1_000_000;
localparam longint unsigned LaneTimeoutReset = 4000;

function automatic logic [AxilAddrWidth-1:0] shadow_register(int word);
  return RegShadowBase + AxilAddrWidth'(4 * word);
endfunction

function automatic logic [AxilAddrWidth-1:0] live_register(int word);
  return RegLiveBase + AxilAddrWidth'(4 * word);
endfunction

function automatic logic [AxilAddrWidth-1:0] lane_timeout_register(int lane);
  return RegLaneEventBase + AxilAddrWidth'(8 * lane);
endfunction

function automatic logic [AxilAddrWidth-1:0] lane_rejoin_register(int lane);
  return RegLaneEventBase + AxilAddrWidth'(8 * lane + 4);
endfunction

function automatic logic [31:0] shadow_modes(instr_cfg_t cfg);
  return {26'b0, 2'(cfg.stp_mode), 2'b0, 2'(cfg.mrt_mode)};
endfunction

function automatic logic [31:0] session_data(bit enable, int account);
  return {15'b0, enable, 16'(account)};
endfunction

function automatic logic [31:0] admin_command_word(admin_cmd_t cmd);
  return {cmd.tag, 12'b0, 4'(cmd.op)};
endfunction

function automatic logic [31:0] admin_target_word(admin_cmd_t cmd);
  return {6'b0, cmd.session, 5'b0, cmd.lane, cmd.instrument};
endfunction

function automatic logic [31:0] admin_argument_word(admin_cmd_t cmd);
  return {11'b0, cmd.shift, 7'b0, cmd.cancel, 3'b0, cmd.purge, 2'b0, 2'(cmd.state)};
endfunction
