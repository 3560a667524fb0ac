// Reset synchronizer that asserts at once and releases two clocks after rst_n_async.
module amp_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic first_q;
  logic second_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
    end else begin
      first_q  <= 1'b1;
      second_q <= first_q;
    end
  end

  assign rst_n_sync = second_q;

endmodule
