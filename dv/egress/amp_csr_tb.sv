// Register block testbench with an AXI4-Lite master and a model of the register map.
`timescale 1ns / 1ps

module amp_csr_tb #(
    parameter int unsigned CounterWidth = 32
);
  import amp_pkg::*;
  import amp_egress_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned AdminQueueDepth = 4;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlaveError = 2'b10;

  // register offsets, from the register map of the interface specification
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegConfig = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h0010;
  localparam logic [15:0] RegLiveOrders = 16'h0014;
  localparam logic [15:0] RegEgressStatus = 16'h0018;
  localparam logic [15:0] RegWheelStatus = 16'h001C;
  localparam logic [15:0] RegWheelHighWater = 16'h0020;
  localparam logic [15:0] RegHoldWindow = 16'h0100;
  localparam logic [15:0] RegSkewBound = 16'h0104;
  localparam logic [15:0] RegLaneTimeout = 16'h0108;
  localparam logic [15:0] RegCancelOnDisconnect = 16'h010C;
  localparam logic [15:0] RegLaneEnable = 16'h0110;
  localparam logic [15:0] RegInstrSelect = 16'h0200;
  localparam logic [15:0] RegCommitStatus = 16'h0204;
  localparam logic [15:0] RegShadow = 16'h0220;
  localparam logic [15:0] RegLive = 16'h0260;
  localparam logic [15:0] RegAdminCommand = 16'h0300;
  localparam logic [15:0] RegAdminTarget = 16'h0304;
  localparam logic [15:0] RegAdminArgument = 16'h0308;
  localparam logic [15:0] RegAdminDoorbell = 16'h030C;
  localparam logic [15:0] RegAdminQueue = 16'h0310;
  localparam logic [15:0] RegSessionLane = 16'h0400;
  localparam logic [15:0] RegSessionIndex = 16'h0404;
  localparam logic [15:0] RegSessionData = 16'h0408;
  localparam logic [15:0] RegSessionDoorbell = 16'h040C;
  localparam logic [15:0] RegCounterClear = 16'h0500;
  localparam logic [15:0] RegEventCountLow = 16'h0510;
  localparam logic [15:0] RegEventCountHigh = 16'h0514;
  localparam logic [15:0] RegFillCountLow = 16'h0518;
  localparam logic [15:0] RegFillCountHigh = 16'h051C;
  localparam logic [15:0] RegRelocationCountHigh = 16'h0554;
  localparam logic [15:0] RegLaneHealth = 16'h0600;
  localparam logic [15:0] RegLaneEvents = 16'h0700;
  localparam logic [15:0] RegRejectCount = 16'h0800;

  // 64-bit counters from EVENT_COUNT_LOW on, a low and a high word each: events, fills, mass
  // cancels, deferred cancels, fired, fired late, self-trade cancels, uncrosses and directory
  // relocations
  localparam int unsigned WideCounters = 9;
  // lane counters: accepted messages, timeouts and rejoins
  localparam int unsigned LaneCounters = 3;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic init_done;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  logic                          s_awvalid;
  logic                          s_awready;
  logic           [        15:0] s_awaddr;
  logic                          s_wvalid;
  logic                          s_wready;
  logic           [        31:0] s_wdata;
  logic           [         3:0] s_wstrb;
  logic                          s_bvalid;
  logic                          s_bready;
  logic           [         1:0] s_bresp;
  logic                          s_arvalid;
  logic                          s_arready;
  logic           [        15:0] s_araddr;
  logic                          s_rvalid;
  logic                          s_rready;
  logic           [        31:0] s_rdata;
  logic           [         1:0] s_rresp;
  seq_cfg_t                      seq_cfg;
  session_write_t                session_wr;
  shadow_write_t                 shadow_wr;
  logic                          shadow_rd_en;
  instr_t                        shadow_rd_instrument;
  logic           [         3:0] shadow_rd_field;
  logic           [        31:0] shadow_rd_data;
  logic                          live_rd_en;
  instr_t                        live_rd_instrument;
  logic           [         3:0] live_rd_field;
  logic           [        31:0] live_rd_data;
  logic                          adm_valid;
  logic                          adm_ready;
  admin_cmd_t                    adm;
  lane_health_t                  lane_health            [      NumLanes];
  logic           [NumLanes-1:0] lane_accept_pulse;
  logic           [NumLanes-1:0] lane_reject_pulse;
  reason_e                       lane_reject_reason     [      NumLanes];
  logic                          late_rej_valid;
  logic                          late_rej_ready;
  reason_e                       late_rej_reason;
  logic           [NumLanes-1:0] lane_timeout_pulse;
  logic           [NumLanes-1:0] lane_rejoin_pulse;
  book_count_t                   book_count;
  logic                          dir_relocated;
  wheel_status_t                 wheel_status;
  commit_status_e                last_commit_status;
  instr_field_t                  last_commit_instrument;
  bucket_shift_t                 bucket_shift;
  trading_state_e                instr_state            [NumInstruments];
  logic           [NumLanes-1:0] cam_used;
  count_t                        live_orders;
  logic           [         3:0] egress_report_level;
  logic           [         3:0] egress_md_level;

  amp_csr #(
      .CounterWidth(CounterWidth)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .s_awvalid             (s_awvalid),
      .s_awready             (s_awready),
      .s_awaddr              (s_awaddr),
      .s_wvalid              (s_wvalid),
      .s_wready              (s_wready),
      .s_wdata               (s_wdata),
      .s_wstrb               (s_wstrb),
      .s_bvalid              (s_bvalid),
      .s_bready              (s_bready),
      .s_bresp               (s_bresp),
      .s_arvalid             (s_arvalid),
      .s_arready             (s_arready),
      .s_araddr              (s_araddr),
      .s_rvalid              (s_rvalid),
      .s_rready              (s_rready),
      .s_rdata               (s_rdata),
      .s_rresp               (s_rresp),
      .seq_cfg               (seq_cfg),
      .session_wr            (session_wr),
      .shadow_wr             (shadow_wr),
      .shadow_rd_en          (shadow_rd_en),
      .shadow_rd_instrument  (shadow_rd_instrument),
      .shadow_rd_field       (shadow_rd_field),
      .shadow_rd_data        (shadow_rd_data),
      .live_rd_en            (live_rd_en),
      .live_rd_instrument    (live_rd_instrument),
      .live_rd_field         (live_rd_field),
      .live_rd_data          (live_rd_data),
      .adm_valid             (adm_valid),
      .adm_ready             (adm_ready),
      .adm                   (adm),
      .lane_health           (lane_health),
      .lane_accept_pulse     (lane_accept_pulse),
      .lane_reject_pulse     (lane_reject_pulse),
      .lane_reject_reason    (lane_reject_reason),
      .late_rej_valid        (late_rej_valid),
      .late_rej_ready        (late_rej_ready),
      .late_rej_reason       (late_rej_reason),
      .lane_timeout_pulse    (lane_timeout_pulse),
      .lane_rejoin_pulse     (lane_rejoin_pulse),
      .book_count            (book_count),
      .dir_relocated         (dir_relocated),
      .wheel_status          (wheel_status),
      .last_commit_status    (last_commit_status),
      .last_commit_instrument(last_commit_instrument),
      .bucket_shift          (bucket_shift),
      .instr_state           (instr_state),
      .cam_used              (cam_used),
      .live_orders           (live_orders),
      .egress_report_level   (egress_report_level),
      .egress_md_level       (egress_md_level)
  );

  // ---------------------------------------------------------------------------
  // CYCLE COUNT
  // ---------------------------------------------------------------------------
  // cycle c is the clock period that ends with the c-th rising edge
  int unsigned edges;
  always @(posedge clk) edges <= edges + 1;

  function automatic int unsigned current_cycle();
    return edges + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-LITE MASTER
  // ---------------------------------------------------------------------------
  // Signals change only at falling edges. Ready and valid seen together at a falling edge
  // mean a handshake on the next rising edge, because the block's ready signals come from
  // flops alone.
  int unsigned response_delay_max;
  bit          write_skew_on;  // W may follow AW by up to three cycles
  int unsigned last_write_handshake;
  int unsigned last_read_handshake;

  // takes the B or R response after a random wait
  task automatic take_response(input bit read, output logic [31:0] data, output logic [1:0] resp);
    repeat (rand_range(0, response_delay_max)) @(negedge clk);
    if (read) s_rready = 1'b1;
    else s_bready = 1'b1;
    forever begin
      #0.1;
      if (read ? s_rvalid : s_bvalid) begin
        data = s_rdata;
        resp = read ? s_rresp : s_bresp;
        @(negedge clk);
        if (read) s_rready = 1'b0;
        else s_bready = 1'b0;
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    bit address_done;
    bit data_done;
    int unsigned skew;
    logic [31:0] ignored;
    skew = (write_skew_on && rand32() % 4 == 0) ? rand_range(1, 3) : 0;
    @(negedge clk);
    s_awvalid = 1'b1;
    s_awaddr  = addr;
    if (skew == 0) begin
      s_wvalid = 1'b1;
      s_wdata  = data;
      s_wstrb  = strb;
    end
    address_done = 1'b0;
    data_done    = 1'b0;
    while (!(address_done && data_done)) begin
      bit address_now;
      bit data_now;
      #0.1;
      address_now = s_awvalid && s_awready;
      data_now    = s_wvalid && s_wready;
      if (address_now) last_write_handshake = current_cycle();
      @(negedge clk);
      if (address_now) begin
        address_done = 1'b1;
        s_awvalid    = 1'b0;
        s_awaddr     = 16'(rand32());
      end
      if (data_now) begin
        data_done = 1'b1;
        s_wvalid  = 1'b0;
        s_wdata   = rand32();
      end
      if (skew > 0) begin
        skew--;
        if (skew == 0) begin
          s_wvalid = 1'b1;
          s_wdata  = data;
          s_wstrb  = strb;
        end
      end
    end
    take_response(1'b0, ignored, resp);
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    s_arvalid = 1'b1;
    s_araddr  = addr;
    forever begin
      #0.1;
      if (s_arready) begin
        last_read_handshake = current_cycle();
        @(negedge clk);
        s_arvalid = 1'b0;
        s_araddr  = 16'(rand32());
        break;
      end
      @(negedge clk);
    end
    take_response(1'b1, data, resp);
  endtask

  task automatic expect_write(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] expected_resp, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    if (resp !== expected_resp) begin
      fail($sformatf("write %h of %h: response %b, expected %b", addr, data, resp, expected_resp));
    end
    if (resp == Okay) model_write(addr, data);
  endtask

  task automatic expect_read(input logic [15:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] expected;
    bit          error;
    axi_read(addr, data, resp);
    expected = model_read(addr, error);
    if (resp !== (error ? SlaveError : Okay)) begin
      fail($sformatf("read %h: response %b, expected %b", addr, resp, error ? SlaveError : Okay));
    end
    if (!error && data !== expected) begin
      fail($sformatf("read %h: %h, expected %h", addr, data, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // UNIT MODELS BEHIND THE BLOCK
  // ---------------------------------------------------------------------------
  // shadow table of the instrument control, cleared by reset
  logic [31:0] shadow_table[NumInstruments][8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (shadow_table[instrument, word]) shadow_table[instrument][word] <= '0;
    end else begin
      if (shadow_wr.valid) begin
        if (shadow_wr.field > 4'd7) fail("shadow write to a word the table does not have");
        shadow_table[shadow_wr.instrument][shadow_wr.field[2:0]] <= shadow_wr.data;
      end
      if (shadow_rd_en) shadow_rd_data <= shadow_table[shadow_rd_instrument][shadow_rd_field[2:0]];
    end
  end

  // live table, whose words the status randomizer sets
  logic [31:0] live_table[NumInstruments][8];

  always @(posedge clk) begin
    if (rst_n && live_rd_en) begin
      if (live_rd_field > 4'd7) fail("live read of a word the table does not have");
      live_rd_data <= live_table[live_rd_instrument][live_rd_field[2:0]];
    end
  end

  // admin commands and session writes seen by the units
  admin_cmd_t     admin_seen  [$];
  session_write_t session_seen[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (adm_valid && adm_ready) admin_seen.push_back(adm);
      if (session_wr.valid) session_seen.push_back(session_wr);
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTER MODEL
  // ---------------------------------------------------------------------------
  typedef enum int {
    CounterReject,
    CounterWide,
    CounterLane  // index is counter * NumLanes + lane
  } counter_kind_e;

  typedef struct {
    int unsigned cycle;
    int unsigned reject[NumReasonCounters];
    bit          wide[WideCounters];
    bit          lane[LaneCounters][NumLanes];
  } pulse_entry_t;

  pulse_entry_t counter_log [$];
  int unsigned  clear_cycles[$];

  function automatic logic [63:0] counter_total(counter_kind_e kind, int unsigned index,
                                                int unsigned last_cycle);
    int unsigned start = 0;
    logic [63:0] total = 0;
    foreach (clear_cycles[i]) if (clear_cycles[i] <= last_cycle) start = clear_cycles[i];
    foreach (counter_log[i]) begin
      if (counter_log[i].cycle >= start && counter_log[i].cycle <= last_cycle) begin
        case (kind)
          CounterReject: total += counter_log[i].reject[index];
          CounterWide:   total += counter_log[i].wide[index];
          default:       total += counter_log[i].lane[index/NumLanes][index%NumLanes];
        endcase
      end
    end
    return total;
  endfunction

  function automatic logic [31:0] counter_value(counter_kind_e kind, int unsigned index);
    logic [63:0] total = counter_total(kind, index, last_read_handshake - 2);
    if (kind == CounterReject) begin
      logic [63:0] limit = (64'd1 << CounterWidth) - 1;
      return 32'((total > limit) ? limit : total);
    end
    return total[31:0];
  endfunction

  function automatic logic [63:0] counter_value64(int unsigned index);
    return counter_total(CounterWide, index, last_read_handshake - 2);
  endfunction

  // ---------------------------------------------------------------------------
  // REGISTER MODEL
  // ---------------------------------------------------------------------------
  logic [31:0] model_rw[logic [15:0]];
  logic [31:0] model_shadow[NumInstruments][8];
  admin_cmd_t admin_expected[$];
  session_write_t session_expected[$];
  logic [31:0] wide_high_latch[WideCounters];
  logic [31:0] watermark_high_latch[NumLanes];
  int unsigned admin_level_model;

  function automatic void model_reset();
    model_rw.delete();
    model_rw[RegHoldWindow]         = 32'd64;
    model_rw[RegSkewBound]          = 32'd1_000_000;
    model_rw[RegLaneTimeout]        = 32'd4_000;
    model_rw[RegCancelOnDisconnect] = 32'd0;
    model_rw[RegLaneEnable]         = (32'd1 << NumLanes) - 1;
    model_rw[RegInstrSelect]        = 32'd0;
    model_rw[RegAdminCommand]       = 32'd0;
    model_rw[RegAdminTarget]        = 32'd0;
    model_rw[RegAdminArgument]      = 32'd0;
    model_rw[RegSessionLane]        = 32'd0;
    model_rw[RegSessionIndex]       = 32'd0;
    model_rw[RegSessionData]        = 32'd0;
    foreach (model_shadow[instrument, word]) model_shadow[instrument][word] = '0;
    admin_expected.delete();
    session_expected.delete();
    admin_seen.delete();
    session_seen.delete();
    foreach (wide_high_latch[counter]) wide_high_latch[counter] = '0;
    foreach (watermark_high_latch[lane]) watermark_high_latch[lane] = '0;
    counter_log.delete();
    clear_cycles.delete();
  endfunction

  function automatic admin_cmd_t model_admin_fields();
    admin_cmd_t command;
    command.op         = admin_op_e'(model_rw[RegAdminCommand][3:0]);
    command.tag        = model_rw[RegAdminCommand][31:16];
    command.instrument = model_rw[RegAdminTarget][7:0];
    command.lane       = model_rw[RegAdminTarget][10:8];
    command.session    = model_rw[RegAdminTarget][25:16];
    command.state      = trading_state_e'(model_rw[RegAdminArgument][1:0]);
    command.purge      = model_rw[RegAdminArgument][4];
    command.cancel     = model_rw[RegAdminArgument][8];
    command.shift      = model_rw[RegAdminArgument][20:16];
    return command;
  endfunction

  function automatic void model_write(logic [15:0] addr, logic [31:0] data);
    if (model_rw.exists(addr)) begin
      model_rw[addr] = data;
    end else if (addr >= RegShadow && addr < RegShadow + 32) begin
      model_shadow[model_rw[RegInstrSelect]][(addr-RegShadow)/4] = data;
    end else if (addr == RegAdminDoorbell && data[0]) begin
      admin_expected.push_back(model_admin_fields());
    end else if (addr == RegSessionDoorbell && data[0]) begin
      session_write_t write;
      write.valid   = 1'b1;
      write.lane    = lane_t'(model_rw[RegSessionLane]);
      write.session = session_t'(model_rw[RegSessionIndex]);
      write.enable  = model_rw[RegSessionData][16];
      write.account = model_rw[RegSessionData][15:0];
      session_expected.push_back(write);
    end
  endfunction

  // Expected read value. Counters follow the pulse log: a read sees pulses of cycles up to two
  // before its address handshake, and a clear acts from the cycle after its write handshake.
  function automatic logic [31:0] model_read(logic [15:0] addr, output bit error);
    int unsigned lane;
    error = 1'b0;
    if (addr[1:0] != 2'b00) begin
      error = 1'b1;
      return '0;
    end
    if (model_rw.exists(addr)) return model_rw[addr];
    if (addr >= RegShadow && addr < RegShadow + 32) begin
      return model_shadow[model_rw[RegInstrSelect]][(addr-RegShadow)/4];
    end
    if (addr >= RegLaneHealth && addr < RegLaneHealth + 16 * NumLanes) begin
      lane = (addr - RegLaneHealth) / 16;
      case (addr[3:2])
        2'd0: return {17'd0, 7'(lane_health[lane].level), 7'd0, lane_health[lane].live};
        2'd1: begin
          watermark_high_latch[lane] = lane_health[lane].watermark[63:32];
          return lane_health[lane].watermark[31:0];
        end
        2'd2: return watermark_high_latch[lane];
        default: return counter_value(CounterLane, lane);
      endcase
    end
    if (addr >= RegLaneEvents && addr < RegLaneEvents + 8 * NumLanes) begin
      lane = (addr - RegLaneEvents) / 8;
      return counter_value(CounterLane, (addr[2] ? 2 : 1) * NumLanes + lane);
    end
    if (addr >= RegEventCountLow && addr <= RegRelocationCountHigh) begin
      int unsigned counter = (addr - RegEventCountLow) / 8;
      if (addr[2]) return wide_high_latch[counter];
      begin
        logic [63:0] value = counter_value64(counter);
        wide_high_latch[counter] = value[63:32];
        return value[31:0];
      end
    end
    if (addr >= RegLive && addr < RegLive + 32) begin
      return live_table[model_rw[RegInstrSelect]][(addr-RegLive)/4];
    end
    if (addr >= RegRejectCount && addr < RegRejectCount + 4 * NumReasonCounters) begin
      return counter_value(CounterReject, (addr - RegRejectCount) / 4);
    end
    case (addr)
      RegId: return 32'h414D_5048;
      RegVersion: return 32'h0001_0000;
      RegConfig: return {11'd0, 5'($clog2(NumOrders)), 8'(NumInstruments), 8'(NumLanes)};
      RegStatus: return {8'(cam_used), 3'd0, 5'(bucket_shift), 7'd0, 1'b1};
      RegLiveOrders: return 32'(live_orders);
      RegEgressStatus: return {20'd0, egress_md_level, 4'd0, egress_report_level};
      RegWheelStatus: return 32'(wheel_status.count);
      RegWheelHighWater: return 32'(wheel_status.high_water);
      RegCommitStatus: return {16'd0, 8'(last_commit_instrument), 8'(last_commit_status)};
      RegShadow + 32: return 32'(instr_state[model_rw[RegInstrSelect]]);
      RegAdminDoorbell, RegSessionDoorbell, RegCounterClear: return '0;
      RegAdminQueue: begin
        return {23'd0, admin_level_model == AdminQueueDepth, 8'(admin_level_model)};
      end
      default: begin
        error = 1'b1;
        return '0;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // STATUS AND PULSE DRIVERS
  // ---------------------------------------------------------------------------
  int unsigned pulse_percent;
  int unsigned pulse_reason_limit;  // reasons drawn below this value, to make collisions common
  bit          pulses_on;

  task automatic randomize_status();
    @(negedge clk);
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_health[lane].live      = rand32();
      lane_health[lane].level     = rand32();
      lane_health[lane].watermark = {rand32(), rand32()};
    end
    foreach (instr_state[instrument]) instr_state[instrument] = trading_state_e'(rand32() % 3);
    last_commit_status      = commit_status_e'(rand_range(0, 11));
    last_commit_instrument  = instr_field_t'(rand32());
    bucket_shift            = bucket_shift_t'(rand_range(6, 20));
    cam_used                = rand32();
    live_orders             = count_t'(rand32());
    egress_report_level     = rand_range(0, 8);
    egress_md_level         = rand_range(0, 8);
    wheel_status.count      = wheel_count_t'(rand32());
    wheel_status.high_water = wheel_count_t'(rand32());
    foreach (live_table[instrument, word]) live_table[instrument][word] = rand32();
  endtask

  // Every pulse is driven in cycle force_cycle, to meet a clear in its apply cycle.
  int unsigned force_cycle;

  function automatic bit draw_pulse(bit forced);
    return forced || (rand32() % 100) < pulse_percent;
  endfunction

  always @(negedge clk) begin
    lane_accept_pulse  <= '0;
    lane_reject_pulse  <= '0;
    lane_timeout_pulse <= '0;
    lane_rejoin_pulse  <= '0;
    late_rej_valid     <= 1'b0;
    late_rej_ready     <= 1'b0;
    book_count         <= '0;
    dir_relocated      <= 1'b0;
    if ((pulses_on || current_cycle() == force_cycle) && rst_n) begin
      automatic bit forced = current_cycle() == force_cycle;
      pulse_entry_t entry;
      entry.cycle = current_cycle();
      foreach (entry.reject[reason]) entry.reject[reason] = 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        automatic reason_e reason = reason_e'(rand32() % pulse_reason_limit);
        automatic bit reject = draw_pulse(forced);
        lane_reject_pulse[lane]  <= reject;
        lane_reject_reason[lane] <= reason;
        if (reject && reason < NumReasonCounters) entry.reject[reason]++;
        for (int counter = 0; counter < LaneCounters; counter++) begin
          entry.lane[counter][lane] = draw_pulse(forced);
        end
        lane_accept_pulse[lane]  <= entry.lane[0][lane];
        lane_timeout_pulse[lane] <= entry.lane[1][lane];
        lane_rejoin_pulse[lane]  <= entry.lane[2][lane];
      end
      begin
        automatic reason_e reason = reason_e'(rand32() % pulse_reason_limit);
        automatic bit valid = draw_pulse(forced);
        automatic bit ready = forced || (rand32() % 2) == 0;
        late_rej_valid  <= valid;
        late_rej_ready  <= ready;
        late_rej_reason <= reason;
        if (valid && ready && reason < NumReasonCounters) entry.reject[reason]++;
      end
      begin
        book_count_t count;
        foreach (entry.wide[counter]) entry.wide[counter] = draw_pulse(forced);
        count.event_done  = entry.wide[0];
        count.fill        = entry.wide[1];
        count.mass_cancel = entry.wide[2];
        count.deferred    = entry.wide[3];
        count.fired       = entry.wide[4];
        count.fire_late   = entry.wide[5];
        count.stp_cancel  = entry.wide[6];
        count.uncross     = entry.wide[7];
        dir_relocated <= entry.wide[8];
        count.reject = draw_pulse(forced);
        count.reason = reason_e'(rand32() % pulse_reason_limit);
        book_count <= count;
        if (count.reject && count.reason < NumReasonCounters) entry.reject[count.reason]++;
      end
      counter_log.push_back(entry);
    end
  end

  // ---------------------------------------------------------------------------
  // CHECK HELPERS
  // ---------------------------------------------------------------------------
  logic [15:0] register_list[$];

  function automatic void build_register_list();
    register_list = {
      RegId,
      RegVersion,
      RegConfig,
      RegStatus,
      RegLiveOrders,
      RegEgressStatus,
      RegWheelStatus,
      RegWheelHighWater,
      RegHoldWindow,
      RegSkewBound,
      RegLaneTimeout,
      RegCancelOnDisconnect,
      RegLaneEnable,
      RegInstrSelect,
      RegCommitStatus,
      RegAdminCommand,
      RegAdminTarget,
      RegAdminArgument,
      RegAdminDoorbell,
      RegAdminQueue,
      RegSessionLane,
      RegSessionIndex,
      RegSessionData,
      RegSessionDoorbell,
      RegCounterClear
    };
    for (int word = 0; word < 2 * WideCounters; word++) begin
      register_list.push_back(RegEventCountLow + 16'(4 * word));
    end
    for (int word = 0; word <= 8; word++) register_list.push_back(RegShadow + 16'(4 * word));
    for (int word = 0; word < 8; word++) register_list.push_back(RegLive + 16'(4 * word));
    for (int word = 0; word < 2 * NumLanes; word++) begin
      register_list.push_back(RegLaneEvents + 16'(4 * word));
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int word = 0; word < 4; word++) begin
        register_list.push_back(RegLaneHealth + 16'(16 * lane + 4 * word));
      end
    end
    for (int reason = 0; reason < NumReasonCounters; reason++) begin
      register_list.push_back(RegRejectCount + 16'(4 * reason));
    end
  endfunction

  task automatic read_all();
    foreach (register_list[i]) expect_read(register_list[i]);
  endtask

  task automatic check_seq_cfg();
    if (seq_cfg.hold_window !== HoldWindowWidth'(model_rw[RegHoldWindow]) ||
        seq_cfg.skew_bound !== model_rw[RegSkewBound] ||
        seq_cfg.lane_timeout !== model_rw[RegLaneTimeout] ||
        seq_cfg.cancel_on_disconnect !== NumLanes'(model_rw[RegCancelOnDisconnect]) ||
        seq_cfg.lane_enable !== NumLanes'(model_rw[RegLaneEnable])) begin
      fail("sequencer settings differ from the registers");
    end
  endtask

  task automatic check_unit_writes();
    repeat (4) @(negedge clk);
    if (session_seen.size() != session_expected.size()) fail("session write count differs");
    foreach (session_expected[i]) begin
      if (session_seen[i] !== session_expected[i]) fail("session write differs");
    end
    if (admin_seen.size() > admin_expected.size()) fail("more admin commands than doorbells");
    foreach (admin_seen[i]) begin
      if (admin_seen[i] !== admin_expected[i]) begin
        fail($sformatf(
             "admin command %0d differs: %p, expected %p", i, admin_seen[i], admin_expected[i]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic reset_block(bit init_at_release);
    @(negedge clk);
    rst_n     = 1'b0;
    init_done = 1'b0;
    repeat (3) @(negedge clk);
    if (s_awready || s_wready || s_arready || s_bvalid || s_rvalid) fail("AXI active in reset");
    model_reset();
    admin_level_model = 0;
    rst_n             = 1'b1;
    init_done         = init_at_release;
  endtask

  // every register's reset value and access
  task automatic test_registers();
    logic [15:0] unmapped[$];
    read_all();

    // read-write registers, legal values
    expect_write(RegHoldWindow, 32'd64, Okay);
    expect_write(RegHoldWindow, 32'd16384, Okay);
    expect_read(RegHoldWindow);
    expect_write(RegHoldWindow, rand_range(64, 16384), Okay);
    expect_write(RegSkewBound, rand32(), Okay);
    expect_write(RegLaneTimeout, rand32(), Okay);
    expect_write(RegCancelOnDisconnect, rand32() % (1 << NumLanes), Okay);
    expect_write(RegLaneEnable, rand32() % (1 << NumLanes), Okay);
    expect_write(RegInstrSelect, rand32() % NumInstruments, Okay);
    for (int word = 0; word < 7; word++) expect_write(RegShadow + 16'(4 * word), rand32(), Okay);
    expect_write(RegShadow + 28, 32'h0000_0032, Okay);
    expect_write(RegAdminCommand, {16'(rand32()), 12'd0, 4'(rand_range(0, 5))}, Okay);
    expect_write(RegAdminTarget, {
                 6'd0, 10'(rand32() % SessionsPerLane), 5'd0, 3'(rand32() % NumLanes), 8'(rand32())
                 }, Okay);
    expect_write(RegAdminArgument, rand32() & 32'h001F_0113, Okay);
    expect_write(RegSessionLane, rand32() % NumLanes, Okay);
    expect_write(RegSessionIndex, rand32() % SessionsPerLane, Okay);
    expect_write(RegSessionData, rand32() & 32'h0001_FFFF, Okay);
    check_seq_cfg();
    read_all();

    // values out of range, reserved bits and partial strobes
    expect_write(RegHoldWindow, 32'd63, SlaveError);
    expect_write(RegHoldWindow, 32'd16385, SlaveError);
    expect_write(RegHoldWindow, 32'h8000_0040, SlaveError);
    expect_write(RegHoldWindow, 32'd100, SlaveError, 4'b0011);
    expect_write(RegSkewBound, 32'd5, SlaveError, 4'b1110);
    expect_write(RegCancelOnDisconnect, 32'd1 << NumLanes, SlaveError);
    expect_write(RegLaneEnable, 32'hFFFF_FFFF, SlaveError);
    expect_write(RegInstrSelect, NumInstruments, SlaveError);
    expect_write(RegShadow + 28, 32'h0000_0003, SlaveError);
    expect_write(RegShadow + 28, 32'h0000_0004, SlaveError);
    expect_write(RegShadow + 28, 32'h0000_0100, SlaveError);
    expect_write(RegAdminCommand, 32'h0000_0006, SlaveError);
    expect_write(RegAdminCommand, 32'h0000_0010, SlaveError);
    expect_write(RegAdminTarget, 32'(NumLanes) << 8, SlaveError);
    expect_write(RegAdminTarget, 32'h0000_0800, SlaveError);
    expect_write(RegAdminArgument, 32'h0000_0004, SlaveError);
    expect_write(RegAdminDoorbell, 32'h0000_0002, SlaveError);
    expect_write(RegSessionLane, NumLanes, SlaveError);
    expect_write(RegSessionIndex, SessionsPerLane, SlaveError);
    expect_write(RegSessionData, 32'h0002_0000, SlaveError);
    expect_write(RegSessionDoorbell, 32'h0000_0003, SlaveError);
    expect_write(RegCounterClear, 32'h8000_0000, SlaveError);
    if (SessionsPerLane < 1024) begin
      expect_write(RegAdminTarget, 32'(SessionsPerLane) << 16, SlaveError);
    end

    // read-only registers refuse writes and keep their value
    foreach (register_list[i]) begin
      logic [15:0] addr = register_list[i];
      bit writable = model_rw.exists(
          addr
      ) || (addr >= RegShadow && addr < RegShadow + 32) || addr == RegAdminDoorbell ||
          addr == RegSessionDoorbell || addr == RegCounterClear;
      if (!writable) expect_write(addr, rand32(), SlaveError);
    end

    // unmapped and unaligned addresses
    unmapped = {
      16'h000C,
      16'h0024,
      16'h0114,
      16'h01FC,
      16'h0208,
      16'h021C,
      16'h0244,
      16'h025C,
      16'h0280,
      16'h0314,
      16'h0410,
      16'h0504,
      16'h050C,
      16'h0558,
      16'h06FC,
      16'h07FC,
      16'h0900,
      16'h1000,
      16'hFFFC,
      16'h0002,
      16'h0101,
      16'h0262,
      16'h0603,
      16'h0705
    };
    unmapped.push_back(RegLaneHealth + 16'(16 * NumLanes));
    unmapped.push_back(RegLaneEvents + 16'(8 * NumLanes));
    foreach (unmapped[i]) begin
      expect_read(unmapped[i]);
      expect_write(unmapped[i], rand32(), SlaveError);
    end

    // writing zero to a doorbell does nothing
    expect_write(RegAdminDoorbell, 32'd0, Okay);
    expect_write(RegSessionDoorbell, 32'd0, Okay);
    read_all();
    check_seq_cfg();
    check_unit_writes();
    if (admin_seen.size() != 0 || session_seen.size() != 0) fail("doorbell of zero acted");

    // status inputs, and high words held from the low-word read
    repeat (3) begin
      randomize_status();
      read_all();
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      expect_read(RegLaneHealth + 16'(16 * lane + 4));
      lane_health[lane].watermark = {rand32(), rand32()};
      expect_read(RegLaneHealth + 16'(16 * lane + 8));
    end
    for (int instrument = 0; instrument < NumInstruments; instrument++) begin
      expect_write(RegInstrSelect, instrument, Okay);
      expect_read(RegShadow + 32);
      for (int word = 0; word < 8; word++) expect_read(RegLive + 16'(4 * word));
      if (instrument % 8 == 0) begin
        for (int word = 0; word < 8; word++) begin
          expect_write(RegShadow + 16'(4 * word), rand32() & ((word == 7) ? 32'h12 : '1), Okay);
        end
        for (int word = 0; word < 9; word++) expect_read(RegShadow + 16'(4 * word));
      end
    end
  endtask

  // the sequencer takes one admin command in the apply cycle of the next write
  task automatic take_command_in_apply_cycle();
    int unsigned apply;
    wait (s_awvalid && s_awready);
    @(negedge clk);
    apply = current_cycle() + 1;
    while (current_cycle() < apply) @(negedge clk);
    adm_ready = 1'b1;
    @(negedge clk);
    adm_ready = 1'b0;
  endtask

  task automatic test_doorbells();
    logic [1:0] resp;

    // admin commands in order, the fifth refused while the queue is full
    adm_ready = 1'b0;
    for (int command = 0; command < AdminQueueDepth; command++) begin
      expect_write(RegAdminCommand, {16'(rand32()), 12'd0, 4'(rand_range(0, 5))}, Okay);
      expect_write(
          RegAdminTarget, {
          6'd0, 10'(rand32() % SessionsPerLane), 5'd0, 3'(rand32() % NumLanes), 8'(rand32())},
          Okay);
      expect_write(RegAdminArgument, rand32() & 32'h001F_0113, Okay);
      expect_write(RegAdminDoorbell, 32'd1, Okay);
      admin_level_model++;
      expect_read(RegAdminQueue);
    end
    expect_write(RegAdminDoorbell, 32'd1, SlaveError);
    expect_read(RegAdminQueue);

    // A doorbell applied in the cycle the sequencer takes a command from the full queue is
    // still refused.
    fork
      axi_write(RegAdminDoorbell, 32'd1, 4'hF, resp);
      take_command_in_apply_cycle();
    join
    if (resp !== SlaveError) fail("doorbell accepted while the queue was full");
    admin_level_model--;
    expect_read(RegAdminQueue);

    // A field write applied in the cycle the sequencer takes a command leaves the command as
    // it was queued.
    fork
      expect_write(RegAdminTarget,
                   32'h0001_0205 & {6'd0, 10'(SessionsPerLane - 1), 5'd0, 3'(NumLanes - 1), 8'hFF},
                   Okay);
      take_command_in_apply_cycle();
    join
    admin_level_model--;
    check_unit_writes();
    if (admin_seen.size() != 2) fail("sequencer did not take two commands");
    expect_write(RegAdminDoorbell, 32'd1, Okay);
    admin_level_model++;
    adm_ready = 1'b1;
    repeat (8) @(negedge clk);
    admin_level_model = 0;
    expect_read(RegAdminQueue);
    check_unit_writes();
    if (admin_seen.size() != AdminQueueDepth + 1) fail("admin commands lost");

    // random doorbells against a sequencer that takes commands at random
    repeat (40) begin
      fork
        begin
          expect_write(RegAdminCommand, {16'(rand32()), 12'd0, 4'(rand_range(0, 5))}, Okay);
          expect_write(RegAdminDoorbell, 32'd1, Okay);
        end
        repeat (rand_range(
            1, 6
        )) begin
          @(negedge clk);
          adm_ready = rand32() % 2;
        end
      join
      adm_ready = 1'b1;
      repeat (4) @(negedge clk);
    end
    check_unit_writes();
    if (admin_seen.size() != admin_expected.size()) fail("admin commands lost");

    // session writes
    repeat (20) begin
      expect_write(RegSessionLane, rand32() % NumLanes, Okay);
      expect_write(RegSessionIndex, rand32() % SessionsPerLane, Okay);
      expect_write(RegSessionData, rand32() & 32'h0001_FFFF, Okay);
      expect_write(RegSessionDoorbell, 32'd1, Okay);
    end
    check_unit_writes();

    // a write and a read offered in one cycle: the write goes first
    write_skew_on = 1'b0;
    fork
      expect_write(RegSkewBound, 32'h1234_5678, Okay);
      begin
        logic [31:0] data;
        axi_read(RegSkewBound, data, resp);
        if (data !== 32'h1234_5678 || resp !== Okay) fail("read overtook a write");
      end
    join
    write_skew_on = 1'b1;
  endtask

  task automatic clear_with_pulses();
    logic [1:0] resp;
    fork
      axi_write(RegCounterClear, 32'd1, 4'hF, resp);
      begin
        wait (s_awvalid && s_awready);
        @(negedge clk);
        force_cycle = current_cycle() + 1;
      end
    join
    if (resp !== Okay) fail("counter clear refused");
    clear_cycles.push_back(last_write_handshake + 1);
    if (force_cycle != last_write_handshake + 1) fail("pulses missed the apply cycle");
    repeat (4) @(negedge clk);
    foreach (counter_log[i]) begin
      if (counter_log[i].cycle == force_cycle) return;
    end
    fail("no pulses in the apply cycle");
  endtask

  task automatic test_counters();
    pulse_percent      = 30;
    pulse_reason_limit = 12;
    pulses_on          = 1'b1;
    repeat (200) @(negedge clk);

    // reads while the counters move check the two-cycle cutoff
    repeat (40) expect_read(RegRejectCount + 16'(4 * rand_range(0, pulse_reason_limit - 1)));
    repeat (10) begin
      int unsigned counter = rand_range(0, WideCounters - 1);
      expect_read(RegEventCountLow + 16'(8 * counter));
      expect_read(RegEventCountLow + 16'(8 * counter + 4));
      expect_read(RegLaneHealth + 16'(16 * rand_range(0, NumLanes - 1) + 12));
      expect_read(RegLaneEvents + 16'(4 * rand_range(0, 2 * NumLanes - 1)));
    end

    // clears in the middle of traffic
    repeat (4) begin
      logic [1:0] resp;
      axi_write(RegCounterClear, 32'd1, 4'hF, resp);
      if (resp !== Okay) fail("counter clear refused");
      clear_cycles.push_back(last_write_handshake + 1);
      repeat (rand_range(0, 30)) @(negedge clk);
      repeat (5) expect_read(RegRejectCount + 16'(4 * rand_range(0, pulse_reason_limit - 1)));
      expect_read(RegEventCountLow + 16'(8 * rand_range(0, WideCounters - 1)));
      expect_read(RegLaneEvents + 16'(4 * rand_range(0, 2 * NumLanes - 1)));
    end

    // a clear with every pulse in its apply cycle leaves each counter at its pulses of that cycle
    pulses_on = 1'b0;
    repeat (6) @(negedge clk);
    clear_with_pulses();
    read_all();
    pulses_on          = 1'b1;

    // every reason at once, then everything at rest
    pulse_reason_limit = 256;
    pulse_percent      = 60;
    repeat (3000) @(negedge clk);
    pulses_on = 1'b0;
    repeat (6) @(negedge clk);
    read_all();
  endtask

  task automatic test_saturation();
    pulse_percent      = 90;
    pulse_reason_limit = 4;
    pulses_on          = 1'b1;
    repeat (200) @(negedge clk);
    pulses_on = 1'b0;
    repeat (6) @(negedge clk);
    for (int reason = 0; reason < 4; reason++) expect_read(RegRejectCount + 16'(4 * reason));
    for (int reason = 0; reason < 4; reason++) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      axi_read(RegRejectCount + 16'(4 * reason), data, resp);
      if (data !== 32'((64'd1 << CounterWidth) - 1)) fail("reject counter not saturated");
    end
    expect_write(RegCounterClear, 32'd1, Okay);
    clear_cycles.push_back(last_write_handshake + 1);
    read_all();
  endtask

  // reset alone, in mid-access, and accesses in the first cycle after it ends
  task automatic test_reset();
    logic [ 1:0] resp;
    logic [31:0] data;

    expect_write(RegHoldWindow, 32'd500, Okay);
    expect_write(RegLaneEnable, 32'd1, Okay);

    // reset while a write waits for its response
    @(negedge clk);
    s_awvalid = 1'b1;
    s_wvalid  = 1'b1;
    s_awaddr  = RegSkewBound;
    s_wdata   = 32'd7;
    s_wstrb   = 4'hF;
    s_bready  = 1'b0;
    while (!s_awready) @(negedge clk);
    @(negedge clk);
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    while (!s_bvalid) @(negedge clk);
    reset_block(1'b0);
    repeat (2) @(negedge clk);
    if (s_bvalid) fail("write response survived reset");

    // a read offered before init_done is taken only after it
    fork
      axi_read(RegHoldWindow, data, resp);
      begin
        repeat (12) begin
          @(negedge clk);
          if (s_arready) fail("read taken before init_done");
        end
        init_done = 1'b1;
      end
    join
    if (data !== 32'd64 || resp !== Okay) fail("hold window not back at its reset value");
    read_all();
    check_seq_cfg();

    // a write offered in reset is taken in the first cycle after it ends
    @(negedge clk);
    rst_n     = 1'b0;
    init_done = 1'b0;
    @(negedge clk);
    model_reset();
    admin_level_model = 0;
    s_awvalid = 1'b1;
    s_wvalid = 1'b1;
    s_awaddr = RegLaneTimeout;
    s_wdata = 32'd99;
    s_wstrb = 4'hF;
    s_bready = 1'b1;
    @(negedge clk);
    if (s_awready || s_wready) fail("write taken in reset");
    rst_n     = 1'b1;
    init_done = 1'b1;
    while (!s_awready) @(negedge clk);
    @(negedge clk);
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    while (!s_bvalid) @(negedge clk);
    if (s_bresp !== Okay) fail("first write after reset refused");
    @(negedge clk);
    s_bready = 1'b0;
    model_write(RegLaneTimeout, 32'd99);
    read_all();
    check_seq_cfg();

    // a read in the first cycle after a reset ends
    @(negedge clk);
    rst_n     = 1'b0;
    init_done = 1'b0;
    s_arvalid = 1'b1;
    s_araddr  = RegLaneEnable;
    s_rready  = 1'b1;
    @(negedge clk);
    model_reset();
    rst_n     = 1'b1;
    init_done = 1'b1;
    while (!s_arready) @(negedge clk);
    @(negedge clk);
    s_arvalid = 1'b0;
    while (!s_rvalid) @(negedge clk);
    if (s_rresp !== Okay || s_rdata !== (32'd1 << NumLanes) - 1) fail("first read after reset");
    @(negedge clk);
    s_rready = 1'b0;
    read_all();
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;

  initial begin
    rst_n     = 1'b0;
    init_done = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    seed_random(seed);

    edges                = 0;
    response_delay_max   = 3;
    pulses_on            = 1'b0;
    pulse_percent        = 0;
    pulse_reason_limit   = 1;
    s_awvalid            = 1'b0;
    s_wvalid             = 1'b0;
    s_arvalid            = 1'b0;
    s_bready             = 1'b0;
    s_rready             = 1'b0;
    s_awaddr             = '0;
    s_wdata              = '0;
    s_wstrb              = '0;
    s_araddr             = '0;
    adm_ready            = 1'b0;
    last_read_handshake  = 0;
    last_write_handshake = 0;
    force_cycle          = 0;
    build_register_list();
    randomize_status();
    reset_block(1'b1);

    case (test_name)
      "registers":  test_registers();
      "doorbells":  test_doorbells();
      "counters":   test_counters();
      "saturation": test_saturation();
      "reset":      test_reset();
      default:      fail({"unknown test ", test_name});
    endcase
    check_unit_writes();
    $display("register block %s: done at cycle %0d", test_name, edges);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(WatchdogCycles * 2.5);
    fail("watchdog expired");
  end

endmodule
