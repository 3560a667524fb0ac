// Live flag and the two timeout counters of one sequencer lane.
module amp_seq_liveness
  import amp_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    open,         // initialization has finished
    input  logic                    enable,
    input  logic [TimeoutWidth-1:0] timeout,      // cycles, zero turns both counters off
    input  logic                    stall,        // the lane's tready is held low
    input  logic                    empty,
    input  logic                    arrival,
    input  logic                    block_valid,  // a decision could release in this cycle
    input  logic                    blocking,     // the watermark holds back a timely head
    input  logic                    rejoin,
    output logic                    live,
    output logic                    heard,        // something arrived since the lane died
    output logic                    death,
    output logic                    rejoined      // the rejoin made the lane live again
);

  logic                    live_q;
  logic                    heard_q;
  logic [TimeoutWidth-1:0] silence_count_q;
  logic [TimeoutWidth-1:0] block_count_q;

  logic                    counting;
  logic                    silence_run;
  logic                    silence_expired;
  logic                    block_run;
  logic                    block_hold;
  logic                    block_expired;

  assign counting = open && enable && live_q && timeout != '0;
  assign silence_run = counting && empty && !arrival && !stall;
  assign block_hold = stall || !block_valid;
  assign block_run = counting && !block_hold && blocking;

  // The counters count up and are compared with the register, so a timeout written while a lane
  // is counting takes effect at once.
  assign silence_expired = silence_count_q >= timeout;
  assign block_expired = block_count_q >= timeout;
  assign death = ((silence_run && silence_expired) || (block_run && block_expired)) && !rejoin;

  // SILENCE COUNTER
  // Any cycle outside the silent state clears the counter, so counting starts again from zero
  // when tready rises.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      silence_count_q <= '0;
    end else if (!silence_run) begin
      silence_count_q <= '0;
    end else if (!silence_expired) begin
      silence_count_q <= silence_count_q + 1'b1;
    end
  end

  // BLOCKING COUNTER
  // Held while the lane is stalled or no decision is taken, cleared once the watermark stops
  // blocking.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count_q <= '0;
    end else if (!counting || (!block_hold && !blocking)) begin
      block_count_q <= '0;
    end else if (block_run && !block_expired) begin
      block_count_q <= block_count_q + 1'b1;
    end
  end

  // LIVE FLAG
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b1;
    end else if (!enable) begin
      live_q <= 1'b0;
    end else if (rejoin) begin
      live_q <= 1'b1;
    end else if (death) begin
      live_q <= 1'b0;
    end
  end

  // Only an arrival after the death can revive a lane, so a silent lane whose old watermark is
  // above the last released timestamp stays dead. An arrival in the cycle of the death counts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heard_q <= 1'b0;
    end else if (live_q && !death) begin
      heard_q <= 1'b0;
    end else if (arrival) begin
      heard_q <= 1'b1;
    end
  end

  // A rejoin decided from an older snapshot finds the lane disabled or already live, and is
  // not a return to life.
  assign rejoined = rejoin && enable && !live_q;

  assign live = live_q;
  assign heard = heard_q;

endmodule
