// Publisher testbench with a byte-level model of both egress streams.
`timescale 1ns / 1ps

module amp_publisher_tb;
  import amp_pkg::*;
  import amp_egress_tb_pkg::*;

  localparam int unsigned NumSources = NumLanes + 1;  // lane queues, then the late queue
  localparam int unsigned LatencyLimit = 4;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned InitCycles = 16;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic init_done;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  logic                               book_valid;
  logic                               book_ready;
  book_out_t                          book;
  logic         [       NumLanes-1:0] lane_rej_valid;
  logic         [       NumLanes-1:0] lane_rej_ready;
  lane_reject_t                       lane_rej       [NumLanes];
  logic                               late_rej_valid;
  logic                               late_rej_ready;
  lane_reject_t                       late_rej;
  logic                               rpt_tvalid;
  logic                               rpt_tready;
  logic         [ReportDataWidth-1:0] rpt_tdata;
  logic                               rpt_tlast;
  logic                               md_tvalid;
  logic                               md_tready;
  logic         [    MdDataWidth-1:0] md_tdata;
  logic                               md_tlast;
  logic         [                3:0] report_level;
  logic         [                3:0] md_level;

  amp_publisher dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .book_valid          (book_valid),
      .book_ready          (book_ready),
      .book                (book),
      .lane_rej_valid      (lane_rej_valid),
      .lane_rej_ready      (lane_rej_ready),
      .lane_rej            (lane_rej),
      .late_rej_valid      (late_rej_valid),
      .late_rej_ready      (late_rej_ready),
      .late_rej            (late_rej),
      .rpt_tvalid          (rpt_tvalid),
      .rpt_tready          (rpt_tready),
      .rpt_tdata           (rpt_tdata),
      .rpt_tlast           (rpt_tlast),
      .md_tvalid           (md_tvalid),
      .md_tready           (md_tready),
      .md_tdata            (md_tdata),
      .md_tlast            (md_tlast),
      .pub_csr_report_level(report_level),
      .pub_csr_md_level    (md_level)
  );

  // ---------------------------------------------------------------------------
  // BYTE MODEL
  // ---------------------------------------------------------------------------
  // Offsets are those of the report and market-data tables of the interface specification.
  typedef logic [511:0] report_bytes_t;
  typedef logic [255:0] md_bytes_t;

  function automatic void put_report(ref report_bytes_t bytes, input int offset, input int count,
                                     input logic [63:0] value);
    for (int i = 0; i < count; i++) bytes[(offset+i)*8+:8] = value[i*8+:8];
  endfunction

  function automatic void put_md(ref md_bytes_t bytes, input int offset, input int count,
                                 input logic [63:0] value);
    for (int i = 0; i < count; i++) bytes[(offset+i)*8+:8] = value[i*8+:8];
  endfunction

  function automatic report_bytes_t model_report(report_t report, logic [47:0] stream_seq);
    report_bytes_t bytes = '0;
    put_report(bytes, 0, 1, 64'(report.rtype));
    put_report(bytes, 1, 1, 64'(report.reason));
    put_report(bytes, 2, 1, 64'(report.side));
    put_report(bytes, 3, 1, 64'(report.order_type));
    put_report(bytes, 4, 1, 64'(report.instrument));
    put_report(bytes, 5, 1, 64'(report.lane));
    put_report(bytes, 6, 2, 64'(report.session));
    put_report(bytes, 8, 8, 64'(stream_seq));
    put_report(bytes, 16, 8, 64'(report.event_seq));
    put_report(bytes, 24, 8, report.ts);
    put_report(bytes, 32, 8, report.coid);
    put_report(bytes, 40, 4, 64'(unsigned'(report.price)));
    put_report(bytes, 44, 4, 64'(report.qty));
    put_report(bytes, 48, 4, 64'(report.leaves));
    put_report(bytes, 52, 4, 64'(report.filled));
    put_report(bytes, 56, 4, 64'(report.match_id));
    put_report(bytes, 60, 4, 64'(report.aux));
    return bytes;
  endfunction

  function automatic report_bytes_t model_reject(lane_reject_t reject, logic [47:0] stream_seq);
    report_bytes_t bytes = '0;
    put_report(bytes, 0, 1, 64'd11);
    put_report(bytes, 1, 1, 64'(reject.reason));
    put_report(bytes, 3, 1, 64'(reject.msg_type));
    put_report(bytes, 4, 1, 64'(reject.instrument));
    put_report(bytes, 5, 1, 64'(reject.lane));
    put_report(bytes, 6, 2, 64'(reject.session));
    put_report(bytes, 8, 8, 64'(stream_seq));
    put_report(bytes, 24, 8, reject.ts);
    put_report(bytes, 32, 8, reject.coid);
    return bytes;
  endfunction

  function automatic md_bytes_t model_md(md_t md, logic [47:0] stream_seq);
    md_bytes_t bytes = '0;
    put_md(bytes, 0, 1, 64'(md.mtype));
    put_md(bytes, 1, 1, 64'(md.side));
    put_md(bytes, 2, 1, 64'(md.instrument));
    put_md(bytes, 3, 1, 64'(md.state));
    put_md(bytes, 4, 6, 64'(stream_seq));
    put_md(bytes, 10, 6, 64'(md.event_seq));
    put_md(bytes, 16, 4, 64'(unsigned'(md.price)));
    put_md(bytes, 20, 8, 64'(md.qty));
    put_md(bytes, 28, 4, 64'(md.count));
    return bytes;
  endfunction

  // ---------------------------------------------------------------------------
  // TEST STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    report_bytes_t bytes;
    bit            event_end;
  } expected_report_t;

  string                   test_name;
  int unsigned             seed;
  int unsigned             rpt_ready_percent;
  int unsigned             md_ready_percent;
  int unsigned             book_valid_percent;
  int unsigned             reject_percent;
  int unsigned             stall_percent;
  int unsigned             events_target;
  int unsigned             rejects_target;

  book_out_t               book_pending       [         $];
  expected_report_t        engine_expected    [         $];
  md_bytes_t               md_expected        [         $];
  lane_reject_t            reject_pending     [NumSources] [$];
  lane_reject_t            reject_expected    [NumSources] [$];
  int unsigned             rejects_made       [NumSources];

  bit                      traffic_on;
  bit                      random_ready;
  bit                      in_reset;
  int unsigned             events_made;
  logic             [47:0] model_report_seq;
  logic             [47:0] model_md_seq;
  logic             [47:0] model_reject_seq;
  logic             [47:0] model_event_seq;
  int unsigned             cycle;
  int unsigned             stall_cycles;
  bit                      engine_open;
  report_bytes_t           report_first_beat;
  md_bytes_t               md_first_beat;
  int unsigned             reports_seen;
  int unsigned             md_seen;
  int unsigned             rejects_seen;
  int                      probe_start;
  int                      latency_worst;
  int unsigned             latency_probes;
  int unsigned             rr_next;
  int unsigned             book_stall_cycles;

  // clears every queue and model counter, as after a reset of the block
  function automatic void model_reset();
    book_pending.delete();
    engine_expected.delete();
    md_expected.delete();
    for (int source = 0; source < NumSources; source++) begin
      reject_pending[source].delete();
      reject_expected[source].delete();
    end
    model_report_seq = 48'd1;
    model_md_seq     = 48'd1;
    model_reject_seq = 48'd1;
    engine_open      = 1'b0;
    probe_start      = -1;
    rr_next          = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS GENERATION
  // ---------------------------------------------------------------------------
  function automatic book_out_t random_item(bit is_md);
    book_out_t item;
    item.is_md             = is_md;
    item.last              = 1'b0;
    item.report.rtype      = report_type_e'(rand_range(1, 10));
    item.report.reason     = reason_e'(rand32());
    item.report.side       = rand32();
    item.report.order_type = order_type_e'(rand32());
    item.report.instrument = rand32();
    item.report.lane       = rand32();
    item.report.session    = rand32();
    item.report.event_seq  = model_event_seq;
    item.report.ts         = rand64();
    item.report.coid       = rand64();
    item.report.price      = rand32();
    item.report.qty        = rand32();
    item.report.leaves     = rand32();
    item.report.filled     = rand32();
    item.report.match_id   = rand32();
    item.report.aux        = rand32();
    item.md.mtype          = md_type_e'(rand_range(1, 3));
    item.md.side           = rand32();
    item.md.instrument     = rand32();
    item.md.state          = trading_state_e'(rand32());
    item.md.event_seq      = model_event_seq;
    item.md.price          = rand32();
    item.md.qty            = rand64();
    item.md.count          = rand32();
    return item;
  endfunction

  // one engine event: reports and market data interleaved, last flag on the final item
  function automatic void make_event(int unsigned reports, int unsigned messages,
                                     bit shuffle = 1'b1);
    bit kinds[$];
    int last_report;
    for (int i = 0; i < reports; i++) kinds.push_back(1'b0);
    for (int i = 0; i < messages; i++) kinds.push_back(1'b1);
    for (int i = kinds.size() - 1; i > 0 && shuffle; i--) begin
      int j = rand32() % (i + 1);
      bit swap = kinds[i];
      kinds[i] = kinds[j];
      kinds[j] = swap;
    end
    last_report = -1;
    foreach (kinds[i]) if (!kinds[i]) last_report = i;
    model_event_seq++;
    foreach (kinds[i]) begin
      book_out_t item = random_item(kinds[i]);
      item.last = (i == kinds.size() - 1);
      book_pending.push_back(item);
      if (kinds[i]) begin
        md_expected.push_back(model_md(item.md, model_md_seq));
        model_md_seq++;
      end else begin
        expected_report_t expected;
        expected.bytes     = model_report(item.report, model_report_seq);
        expected.event_end = (i == last_report);
        engine_expected.push_back(expected);
        model_report_seq++;
      end
    end
    events_made++;
  endfunction

  function automatic lane_reject_t junk_reject();
    lane_reject_t reject;
    reject.reason     = reason_e'(rand32());
    reject.lane       = lane_t'(rand32());
    reject.msg_type   = rand32();
    reject.session    = rand32();
    reject.instrument = rand32();
    reject.ts         = rand64();
    reject.coid       = rand64();
    return reject;
  endfunction

  function automatic lane_reject_t random_reject(int unsigned source);
    lane_reject_t reject;
    reject.reason     = reason_e'(rand_range(1, 10));
    reject.lane       = (source < NumLanes) ? lane_t'(source) : lane_t'(rand32());
    reject.msg_type   = rand32();
    reject.session    = rand32();
    reject.instrument = rand32();
    reject.ts         = rand64();
    // the top byte of the client order ID names the source queue for the monitor
    reject.coid       = {8'(source), 24'(rejects_made[source]), rand32()};
    rejects_made[source]++;
    return reject;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || in_reset) begin
      // a probe item may already wait while the block is in reset
      book_valid <= book_pending.size() > 0;
      if (book_pending.size() > 0) book <= book_pending[0];
      lane_rej_valid <= '0;
      late_rej_valid <= 1'b0;
      rpt_tready     <= 1'b0;
      md_tready      <= 1'b0;
    end else begin
      // book items
      if (book_valid && !book_ready && init_done) book_stall_cycles++;
      if (book_valid && book_ready) begin
        if (probe_start == -2) probe_start = cycle;
        void'(book_pending.pop_front());
      end
      if (traffic_on && events_made < events_target && book_pending.size() < 8) begin
        make_event(rand_range(0, 4), rand_range(0, 4));
      end
      if (!book_valid || book_ready) begin
        if (book_pending.size() > 0 && (!traffic_on || chance(book_valid_percent))) begin
          book_valid <= 1'b1;
          book       <= book_pending[0];
        end else begin
          book_valid <= 1'b0;
          book       <= random_item(rand32() % 2);
        end
      end

      // reject records, with the round robin checked against the offers of this cycle
      begin
        automatic logic [NumSources-1:0] offered = {late_rej_valid, lane_rej_valid};
        automatic logic [NumSources-1:0] taken = {late_rej_ready, lane_rej_ready} & offered;
        if (taken != '0) begin
          automatic int expected = -1;
          for (int step = 0; step < NumSources && expected < 0; step++) begin
            automatic int source = (rr_next + step) % NumSources;
            if (offered[source]) expected = source;
          end
          if (taken != (NumSources'(1) << expected)) begin
            fail($sformatf(
                 "round robin took %b from offers %b, pointer %0d", taken, offered, rr_next));
          end
          rr_next = (expected + 1) % NumSources;
        end
      end
      for (int source = 0; source < NumSources; source++) begin
        automatic bit valid_now = (source < NumLanes) ? lane_rej_valid[source] : late_rej_valid;
        automatic bit ready_now = (source < NumLanes) ? lane_rej_ready[source] : late_rej_ready;
        if (valid_now && ready_now) begin
          reject_expected[source].push_back(reject_pending[source].pop_front());
        end
        if (traffic_on && rejects_made[source] < rejects_target &&
            reject_pending[source].size() < 4 && chance(
                reject_percent
            )) begin
          reject_pending[source].push_back(random_reject(source));
        end
        if (!valid_now || ready_now) begin
          automatic bit offer = reject_pending[source].size() > 0 && chance(60);
          if (source < NumLanes) begin
            lane_rej_valid[source] <= offer;
            lane_rej[source]       <= offer ? reject_pending[source][0] : junk_reject();
          end else begin
            late_rej_valid <= offer;
            late_rej       <= offer ? reject_pending[source][0] : junk_reject();
          end
        end
      end

      // egress backpressure, with occasional long stalls
      if (!random_ready) begin
        rpt_tready <= 1'b1;
        md_tready  <= 1'b1;
      end else if (stall_cycles > 0) begin
        stall_cycles = stall_cycles - 1;
        rpt_tready <= 1'b0;
        md_tready  <= chance(50);
      end else begin
        if (chance(stall_percent)) stall_cycles = rand_range(20, 120);
        rpt_tready <= chance(rpt_ready_percent);
        md_tready  <= chance(md_ready_percent);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (!init_done) begin
        if (rpt_tvalid || md_tvalid || book_ready || lane_rej_ready != '0 || late_rej_ready) begin
          fail("handshake offered before init_done");
        end
      end

      // latency probe: book handshake to the first report beat
      if (probe_start >= 0 && rpt_tvalid && rpt_tready && !rpt_tlast) begin
        automatic int latency = int'(cycle) - probe_start;
        $display("publisher latency probe: %0d cycles from book item to first report beat",
                 latency);
        if (latency > LatencyLimit) fail("book item to first beat latency over the limit");
        if (latency > latency_worst) latency_worst = latency;
        latency_probes++;
        probe_start = -1;
      end

      // report stream
      if (rpt_tvalid && rpt_tready) begin
        if (!rpt_tlast) begin
          report_first_beat[255:0] = rpt_tdata;
        end else begin
          report_bytes_t received;
          received = {rpt_tdata, report_first_beat[255:0]};
          if (received[7:0] == 8'd11) begin
            automatic int  source = received[32*8+56+:8];
            report_bytes_t expected;
            if (engine_open) fail("lane reject merged inside an engine event");
            if (source >= NumSources || reject_expected[source].size() == 0) begin
              fail($sformatf("unexpected lane reject from source %0d", source));
            end
            expected = model_reject(reject_expected[source].pop_front(), model_reject_seq);
            if (received !== expected) begin
              fail($sformatf("lane reject mismatch\n got %h\n exp %h", received, expected));
            end
            model_reject_seq++;
            rejects_seen++;
          end else begin
            expected_report_t expected;
            if (engine_expected.size() == 0) fail("unexpected engine report");
            expected = engine_expected.pop_front();
            if (received !== expected.bytes) begin
              fail($sformatf("engine report mismatch\n got %h\n exp %h", received, expected.bytes));
            end
            engine_open = !expected.event_end;
            reports_seen++;
          end
        end
      end

      // market-data stream
      if (md_tvalid && md_tready) begin
        if (!md_tlast) begin
          md_first_beat[127:0] = md_tdata;
        end else begin
          md_bytes_t received;
          received = {md_tdata, md_first_beat[127:0]};
          if (md_expected.size() == 0) fail("unexpected market-data message");
          if (received !== md_expected[0]) begin
            fail($sformatf("market-data mismatch\n got %h\n exp %h", received, md_expected[0]));
          end
          void'(md_expected.pop_front());
          md_seen++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  function automatic bit all_drained();
    if (book_pending.size() != 0 || engine_expected.size() != 0 || md_expected.size() != 0) begin
      return 1'b0;
    end
    for (int source = 0; source < NumSources; source++) begin
      if (reject_pending[source].size() != 0 || reject_expected[source].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // offer a probe event in reset, release reset, then raise init_done after init_cycles
  task automatic start_block(int unsigned init_cycles);
    traffic_on   = 1'b0;
    random_ready = 1'b0;
    make_event(1, 0);
    probe_start = -2;
    @(negedge clk);
    if (book_ready) fail("book_ready high in reset");
    rst_n    = 1'b1;
    in_reset = 1'b0;
    repeat (init_cycles) @(negedge clk);
    init_done = 1'b1;
  endtask

  task automatic run_traffic(int unsigned events);
    events_target = events_made + events;
    for (int source = 0; source < NumSources; source++) begin
      rejects_made[source] = 0;
    end
    @(negedge clk);
    wait (probe_start == -1);
    @(negedge clk);
    traffic_on   = 1'b1;
    random_ready = 1'b1;
    wait (events_made >= events_target);
    @(negedge clk);
  endtask

  // An event whose last item is market data closes its report group by an end mark only, so
  // rejects offered after it must still leave.
  task automatic drain();
    for (int source = 0; source < NumSources; source++) begin
      rejects_made[source] = rejects_target;
    end
    traffic_on = 1'b0;
    while (!all_drained()) @(negedge clk);
    make_event(2, 2, 1'b0);
    while (!all_drained()) @(negedge clk);
    for (int source = 0; source < NumSources; source++) begin
      reject_pending[source].push_back(random_reject(source));
    end
    while (!all_drained()) @(negedge clk);
    repeat (20) @(negedge clk);
    if (rpt_tvalid || md_tvalid) fail("stream still valid after the model drained");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    seed_random(seed);

    rpt_ready_percent  = 100;
    md_ready_percent   = 100;
    book_valid_percent = 70;
    reject_percent     = 5;
    stall_percent      = 0;
    events_target      = 0;
    rejects_target     = 40;
    case (test_name)
      "basic": ;
      "backpressure", "reset": begin
        rpt_ready_percent  = 45;
        md_ready_percent   = 55;
        book_valid_percent = 90;
        reject_percent     = 20;
        stall_percent      = 1;
        rejects_target     = 120;
      end
      default: fail({"unknown test ", test_name});
    endcase

    cycle             = 0;
    events_made       = 0;
    latency_worst     = 0;
    latency_probes    = 0;
    reports_seen      = 0;
    md_seen           = 0;
    rejects_seen      = 0;
    stall_cycles      = 0;
    book_stall_cycles = 0;
    model_event_seq   = 48'd0;
    model_reset();

    in_reset  = 1'b1;
    rst_n     = 1'b0;
    init_done = 1'b0;
    repeat (4) @(negedge clk);
    start_block(InitCycles);
    run_traffic((test_name == "basic") ? 600 : 1500);

    if (test_name == "reset") begin
      // reset in mid-traffic, then traffic from the first cycle after it ends
      repeat (rand_range(1, 40)) @(negedge clk);
      #0.4;
      rst_n    = 1'b0;
      in_reset = 1'b1;
      init_done = 1'b0;
      repeat (3) @(negedge clk);
      if (rpt_tvalid || md_tvalid || book_ready) fail("handshake offered during reset");
      model_reset();
      start_block(0);
      run_traffic(1000);
    end

    drain();
    $display("publisher %s: %0d engine reports, %0d market-data messages, %0d lane rejects",
             test_name, reports_seen, md_seen, rejects_seen);
    $display("publisher latency: worst %0d cycles over %0d probes", latency_worst, latency_probes);
    $display("publisher engine stalled by full queues for %0d cycles", book_stall_cycles);
    if (test_name != "basic" && book_stall_cycles < 100)
      fail("backpressure never reached the engine");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(WatchdogCycles * 2.5);
    fail("watchdog expired");
  end

endmodule
