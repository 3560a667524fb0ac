// Register map of the AXI4-Lite register block.
package amp_csr_pkg;
  import amp_pkg::*;

  typedef logic [AxilAddrWidth-1:0] addr_t;
  typedef logic [AxilDataWidth-1:0] word_t;

  // ---------------------------------------------------------------------------
  // ADDRESSES
  // ---------------------------------------------------------------------------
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

endpackage
