// Engine testbench: sequenced events in, every report and market-data item checked against the reference model.
`timescale 1ns / 1ps

module amp_book_tb;
  import amp_book_core_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  amp_book_if bus (.clk(clk));

`ifdef AMP_GATE_LEVEL
  logic [0:amp_pkg::NumInstruments-1][$bits(amp_pkg::trading_state_e)-1:0] engine_instr_state;
`endif

  amp_engine u_engine (
      .clk                   (clk),
      .rst_n                 (bus.rst_n),
      .ev_valid              (bus.ev_valid),
      .ev_ready              (bus.ev_ready),
      .ev                    (bus.ev),
      .out_valid             (bus.out_valid),
      .out_ready             (bus.out_ready),
      .out                   (bus.book_out),
      .shadow_wr             (bus.shadow_wr),
      .shadow_rd_en          (bus.shadow_rd_en),
      .shadow_rd_instrument  (bus.shadow_rd_instrument),
      .shadow_rd_field       (bus.shadow_rd_field),
      .shadow_rd_data        (bus.shadow_rd_data),
      .live_rd_en            (1'b0),
      .live_rd_instrument    ('0),
      .live_rd_field         ('0),
      .live_rd_data          (),
      .last_commit_status    (bus.last_commit_status),
      .last_commit_instrument(bus.last_commit_instrument),
      .bucket_shift          (bus.bucket_shift),
`ifdef AMP_GATE_LEVEL
      .instr_state           (engine_instr_state),
`else
      .instr_state           (bus.instr_state),
`endif
      .count                 (bus.count),
      .cam_used              (bus.cam_used),
      .dir_relocated         (bus.dir_relocated),
      .live_orders           (bus.live_orders),
      .sweep_done            (bus.sweep_done)
  );

`ifdef AMP_GATE_LEVEL
  // A netlist has no match core to tap and packs the state array into one vector. The tap is
  // tied off, which only the throughput and latency tests would notice.
  for (genvar instrument = 0; instrument < amp_pkg::NumInstruments; instrument++) begin : g_state
    assign bus.instr_state[instrument] = amp_pkg::trading_state_e'(engine_instr_state[instrument]);
  end

  assign bus.core_take = 1'b0;
  assign bus.core_seq  = '0;
`else
  assign bus.core_take = u_engine.u_match_core.vev_valid && u_engine.u_match_core.vev_ready;
  assign bus.core_seq  = u_engine.u_match_core.vev.ev.seq;
`endif

  amp_book_core_env env;

  initial begin
    env = new(bus);
    fork
      env.run_cycles();
    join_none
    env.run();
  end

endmodule
