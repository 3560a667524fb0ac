`timescale 1ns / 1ps
// Random traffic into one RAM wrapper, checked against an array model.
module amp_common_ram_check #(
    parameter int unsigned Depth           = 64,
    parameter int unsigned Width           = 8,
    parameter bit          OneReadOneWrite = 1'b0,
    parameter int unsigned Cycles          = 1000
) (
    input  logic clk,
    input  logic start,
    output logic done
);

  localparam int unsigned AddressWidth = $clog2(Depth);
  localparam int unsigned RecentWrites = 16;

  logic                    rd_en;
  logic [AddressWidth-1:0] rd_addr;
  logic [       Width-1:0] rd_data;
  logic                    wr_en;
  logic [AddressWidth-1:0] wr_addr;
  logic [       Width-1:0] wr_data;

  // DEVICE UNDER TEST
  if (OneReadOneWrite) begin : g_1r1w
    amp_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk(clk),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : g_sp
    amp_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk(clk),
        .en(rd_en || wr_en),
        .we(wr_en),
        .addr(wr_en ? wr_addr : rd_addr),
        .wdata(wr_data),
        .rdata(rd_data)
    );
  end

  // MODEL
  logic        [       Width-1:0] model_word [       Depth];
  bit                             model_known[       Depth];
  logic        [AddressWidth-1:0] recent_addr[RecentWrites];
  int unsigned                    writes;

  function automatic logic [AddressWidth-1:0] random_address();
    return AddressWidth'($urandom_range(Depth - 1, 0));
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
      word[bit_index] = 1'($urandom());
    end
    return word;
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%m: %s", reason);
  endtask

  // TRAFFIC
  initial begin : traffic
    bit               read_pending;
    bit               expected_known;
    logic [Width-1:0] expected;
    bit               held_valid;
    logic [Width-1:0] held;

    done = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    read_pending = 1'b0;
    expected_known = 1'b0;
    expected = '0;
    held_valid = 1'b0;
    held = '0;
    writes = 0;
    for (int unsigned index = 0; index < RecentWrites; index++) begin
      recent_addr[index] = '0;
    end

    wait (start);
    for (int unsigned cycle = 0; cycle <= Cycles; cycle++) begin
      @(negedge clk);

      // Result of the last cycle
      if (read_pending) begin
        if (expected_known && rd_data !== expected) begin
          fail($sformatf("%0dx%0d read %h, expected %h", Depth, Width, rd_data, expected));
        end
        held = rd_data;
        held_valid = 1'b1;
      end else if (held_valid && rd_data !== held) begin
        fail($sformatf("%0dx%0d output changed without a read", Depth, Width));
      end

      // Next operation
      rd_en = 1'b0;
      wr_en = 1'b0;
      if (cycle < Cycles) begin
        case ($urandom_range(
            3, 0
        ))
          0: ;
          1: wr_en = 1'b1;
          2: rd_en = 1'b1;
          default: begin
            wr_en = 1'b1;
            rd_en = OneReadOneWrite;
          end
        endcase
      end
      rd_addr = ($urandom_range(1, 0) == 0 || writes == 0) ? random_address() :
          recent_addr[$urandom_range(RecentWrites-1, 0)];
      wr_addr = ($urandom_range(3, 0) == 0) ? rd_addr : random_address();
      wr_data = random_word();

      read_pending = rd_en;
      if (rd_en) begin
        expected = model_word[rd_addr];
        expected_known = model_known[rd_addr];
      end
      if (wr_en) begin
        model_word[wr_addr] = wr_data;
        model_known[wr_addr] = 1'b1;
        recent_addr[writes%RecentWrites] = wr_addr;
        writes++;
      end
    end
    done = 1'b1;
  end

endmodule
