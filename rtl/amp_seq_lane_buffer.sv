// Message buffer, head timestamp and watermark of one sequencer lane.
module amp_seq_lane_buffer
  import amp_pkg::*;
#(
    parameter int unsigned Depth  = LaneBufferDepth,
    parameter int unsigned TsBits = TsWidth
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            open,        // initialization has finished
    input  logic                            msg_valid,
    output logic                            msg_ready,
    input  lane_msg_t                       msg,
    input  logic                            pop,         // the head leaves in this cycle
    output logic                            head_valid,
    output logic      [         TsBits-1:0] head_ts,
    output lane_msg_t                       head_msg,
    output logic      [         TsBits-1:0] watermark,
    output logic                            arrival,     // a message or heartbeat was taken
    output logic      [$clog2(Depth+1)-1:0] level
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam logic [FillWidth-1:0] LevelFull = FillWidth'(Depth);
  localparam logic [FillWidth-1:0] LevelOne = FillWidth'(1);
  localparam logic [AddrWidth-1:0] AddrStep = AddrWidth'(1);

  logic      [FillWidth-1:0] level_q;
  logic      [AddrWidth-1:0] write_addr_q;
  logic      [AddrWidth-1:0] read_addr_q;
  logic                      head_valid_q;
  logic      [   TsBits-1:0] head_ts_q;
  logic                      refill_q;  // RAM read of the next head issued last cycle
  logic                      load_q;  // RAM read of a head that skipped the queue issued last cycle
  logic      [   TsBits-1:0] watermark_q;

  logic                      take;
  logic                      push;
  logic                      empty_after_pop;
  logic                      bypass;
  logic                      refill;
  logic                      read_enable;
  logic      [AddrWidth-1:0] read_addr;
  lane_msg_t                 read_data;

  assign msg_ready       = open && level_q != LevelFull;
  assign take            = msg_valid && msg_ready;
  assign push            = take && msg.kind != MSG_HEARTBEAT;
  assign empty_after_pop = level_q == '0 || (level_q == LevelOne && pop);
  assign bypass          = push && empty_after_pop;
  assign refill          = pop && !empty_after_pop;

  // BUFFER RAM
  // Every message is written to the RAM, the head included. The head's timestamp goes to a flop
  // in the cycle of its arrival, and its payload reaches the RAM output register a cycle later,
  // before the first decision that can select it.
  assign read_enable     = refill || load_q;
  assign read_addr       = refill ? read_addr_q + AddrStep : read_addr_q;

  amp_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(lane_msg_t))
  ) u_ram (
      .clk    (clk),
      .rd_en  (read_enable),
      .rd_addr(read_addr),
      .rd_data(read_data),
      .wr_en  (push),
      .wr_addr(write_addr_q),
      .wr_data(msg)
  );

  // POINTERS AND LEVEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q      <= '0;
      write_addr_q <= '0;
      read_addr_q  <= '0;
    end else begin
      if (push != pop) begin
        level_q <= push ? level_q + LevelOne : level_q - LevelOne;
      end
      if (push) begin
        write_addr_q <= write_addr_q + AddrStep;
      end
      if (pop) begin
        read_addr_q <= read_addr_q + AddrStep;
      end
    end
  end

  // HEAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      refill_q     <= 1'b0;
      load_q       <= 1'b0;
    end else begin
      refill_q <= refill;
      load_q   <= bypass;
      if (pop) begin
        head_valid_q <= bypass;
      end else if (refill_q || bypass) begin
        head_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      head_ts_q <= msg.ts[TsBits-1:0];
    end else if (refill_q) begin
      head_ts_q <= read_data.ts[TsBits-1:0];
    end
  end

  // WATERMARK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watermark_q <= '0;
    end else if (take) begin
      watermark_q <= msg.ts[TsBits-1:0];
    end
  end

  assign head_valid = head_valid_q;
  assign head_ts    = head_ts_q;
  assign head_msg   = read_data;
  assign watermark  = watermark_q;
  assign arrival    = take;
  assign level      = level_q;

endmodule
