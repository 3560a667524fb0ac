// Two-beat AXI4-Stream output register of the publisher, with room for the next message.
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

  // The next slot makes load_ready a flop, so tready never reaches the merge logic upstream.
  logic                   next_valid;
  logic [2*BeatWidth-1:0] next_data;
  logic [  BeatWidth-1:0] second_beat;
  logic                   load_take;
  logic                   current_free;
  logic                   first_done;
  logic                   start_from_next;
  logic                   start_from_load;
  logic [2*BeatWidth-1:0] start_data;

  assign load_ready      = !next_valid;
  assign load_take       = load_valid && load_ready;
  assign current_free    = !tvalid || (tlast && tready);
  assign first_done      = tvalid && tready && !tlast;
  assign start_from_next = current_free && next_valid;
  assign start_from_load = current_free && !next_valid && load_take;
  assign start_data      = next_valid ? next_data : load_data;

  // CURRENT MESSAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
    end else if (current_free) begin
      tvalid <= start_from_next || start_from_load;
      tlast  <= 1'b0;
    end else if (first_done) begin
      tlast <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_from_next || start_from_load) begin
      tdata       <= start_data[BeatWidth-1:0];
      second_beat <= start_data[2*BeatWidth-1:BeatWidth];
    end else if (first_done) begin
      tdata <= second_beat;
    end
  end

  // NEXT MESSAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (start_from_next) begin
      next_valid <= 1'b0;
    end else if (load_take && !start_from_load) begin
      next_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_take && !start_from_load) begin
      next_data <= load_data;
    end
  end

endmodule
