`timescale 1ns / 1ps
// Testbench of the FIFO, the reset synchronizer and the RAM wrappers.
module amp_common_tb;

  localparam int unsigned FifoWidth = 16;
  localparam int unsigned FifoDepth = 5;
  localparam int unsigned FifoCycles = 20000;
  localparam int unsigned RamCycles = 20000;
  localparam int unsigned WatchdogCycles = 200000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n_async;
  logic rst_n;
  longint unsigned cycles;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  amp_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync(rst_n)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > longint'(WatchdogCycles)) begin
      fail("watchdog: the test did not end");
    end
  end

  // FIFO
  logic                           fifo_in_valid;
  logic                           fifo_in_ready;
  logic [          FifoWidth-1:0] fifo_in_data;
  logic                           fifo_out_valid;
  logic                           fifo_out_ready;
  logic [          FifoWidth-1:0] fifo_out_data;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;

  amp_fifo #(
      .Width(FifoWidth),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fifo_in_valid),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data),
      .count(fifo_count)
  );

  // RAM CHECKERS
  logic       ram_sp_start;
  logic       ram_1r1w_start;
  logic [4:0] ram_done;

  amp_common_ram_check #(
      .Depth(64),
      .Width(64),
      .OneReadOneWrite(1'b0),
      .Cycles(RamCycles)
  ) u_sp_flops (
      .clk  (clk),
      .start(ram_sp_start),
      .done (ram_done[0])
  );

  amp_common_ram_check #(
      .Depth(7000),
      .Width(40),
      .OneReadOneWrite(1'b0),
      .Cycles(RamCycles)
  ) u_sp_tiles (
      .clk  (clk),
      .start(ram_sp_start),
      .done (ram_done[1])
  );

  amp_common_ram_check #(
      .Depth(48),
      .Width(20),
      .OneReadOneWrite(1'b1),
      .Cycles(RamCycles)
  ) u_1r1w_flops (
      .clk  (clk),
      .start(ram_1r1w_start),
      .done (ram_done[2])
  );

  amp_common_ram_check #(
      .Depth(512),
      .Width(70),
      .OneReadOneWrite(1'b1),
      .Cycles(RamCycles)
  ) u_1r1w_regfile (
      .clk  (clk),
      .start(ram_1r1w_start),
      .done (ram_done[3])
  );

  amp_common_ram_check #(
      .Depth(4096),
      .Width(40),
      .OneReadOneWrite(1'b1),
      .Cycles(RamCycles)
  ) u_1r1w_copies (
      .clk  (clk),
      .start(ram_1r1w_start),
      .done (ram_done[4])
  );

  // FIFO TRAFFIC
  // Inputs change at the falling edge, so the handshakes of the next rising edge are known
  // then and the model moves ahead of the FIFO by half a cycle.
  task automatic run_fifo();
    logic [FifoWidth-1:0] model[$];
    int unsigned reset_cycle;
    reset_cycle = FifoCycles / 2;
    for (int unsigned cycle = 0; cycle < FifoCycles; cycle++) begin
      @(negedge clk);
      if (cycle == reset_cycle) begin
        check_reset();
        model.delete();
      end
      fifo_in_valid  = $urandom_range(9, 0) < 6;
      fifo_in_data   = FifoWidth'($urandom());
      fifo_out_ready = $urandom_range(9, 0) < ((cycle / 2000) % 2 == 0 ? 3 : 8);
      #0.1;
      if (32'(fifo_count) != model.size()) begin
        fail($sformatf("FIFO count %0d, expected %0d", fifo_count, model.size()));
      end
      if (fifo_in_ready != (model.size() < FifoDepth)) begin
        fail("FIFO in_ready disagrees with the model");
      end
      if (fifo_out_valid != (model.size() != 0)) begin
        fail("FIFO out_valid disagrees with the model");
      end
      if (fifo_out_valid && fifo_out_ready) begin
        if (fifo_out_data !== model[0]) begin
          fail($sformatf("FIFO gave %h, expected %h", fifo_out_data, model[0]));
        end
        void'(model.pop_front());
      end
      if (fifo_in_valid && fifo_in_ready) begin
        model.push_back(fifo_in_data);
      end
    end
    @(negedge clk);
    fifo_in_valid  = 1'b0;
    fifo_out_ready = 1'b0;
  endtask

  // The reset clears the FIFO at once and is released on the second rising edge.
  task automatic check_reset();
    #0.3 rst_n_async = 1'b0;
    #0.1;
    if (rst_n !== 1'b0 || fifo_count !== '0 || fifo_out_valid !== 1'b0) begin
      fail("reset did not clear the FIFO at once");
    end
    @(negedge clk);
    #0.3 rst_n_async = 1'b1;
    @(posedge clk);
    #0.1;
    if (rst_n !== 1'b0) begin
      fail("reset released after one clock");
    end
    @(posedge clk);
    #0.1;
    if (rst_n !== 1'b1) begin
      fail("reset not released after two clocks");
    end
    @(negedge clk);
  endtask

  // MAIN
  initial begin : main
    int unsigned seed;
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "fifo";
    end
    void'($urandom(seed));

    cycles = 0;
    rst_n_async = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_in_data = '0;
    fifo_out_ready = 1'b0;
    ram_sp_start = 1'b0;
    ram_1r1w_start = 1'b0;
    repeat (4) @(negedge clk);
    rst_n_async = 1'b1;
    repeat (4) @(negedge clk);

    case (test_name)
      "fifo":  run_fifo();
      "ram_sp": begin
        ram_sp_start = 1'b1;
        wait (ram_done[1:0] == 2'b11);
      end
      "ram_1r1w": begin
        ram_1r1w_start = 1'b1;
        wait (ram_done[4:2] == 3'b111);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (4) @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
