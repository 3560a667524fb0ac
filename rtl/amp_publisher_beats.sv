// Two-beat AXI4-Stream output register of the publisher.
module amp_publisher_beats #(
    parameter int unsigned BeatWidth = 256
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   load_valid,
    output logic                   load_ready,
    input  logic [2*BeatWidth-1:0] load_data,
    output logic                   tvalid,
    input  logic                   tready,
    output logic [  BeatWidth-1:0] tdata,
    output logic                   tlast
);

  logic                 load_take;
  logic                 beat_first_done;
  logic                 beat_last_done;
  logic [BeatWidth-1:0] second_beat;

  assign load_ready      = !tvalid || (tlast && tready);
  assign load_take       = load_valid && load_ready;
  assign beat_first_done = tvalid && tready && !tlast;
  assign beat_last_done  = tvalid && tready && tlast;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
    end else if (load_take) begin
      tvalid <= 1'b1;
      tlast  <= 1'b0;
    end else if (beat_first_done) begin
      tlast <= 1'b1;
    end else if (beat_last_done) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (load_take) begin
      tdata       <= load_data[BeatWidth-1:0];
      second_beat <= load_data[2*BeatWidth-1:BeatWidth];
    end else if (beat_first_done) begin
      tdata <= second_beat;
    end
  end

endmodule
