// Session table of one lane, cleared by a sweep after reset.
module amp_lane_session_table
  import amp_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input logic clk,
    input logic rst_n,
    output logic sweep_done,
    input session_write_t session_wr,
    input logic lookup_en,
    input logic [LaneSessionWidth-1:0] lookup_session,
    output logic lookup_enable,  // valid the cycle after lookup_en
    output account_t lookup_account
);

  localparam int unsigned EntryWidth = 1 + AccountWidth;
  localparam logic [LaneSessionWidth-1:0] LastSession = LaneSessionWidth'(SessionsPerLane - 1);

  // SWEEP
  logic                        sweep_active_q;
  logic                        sweep_done_q;
  logic [LaneSessionWidth-1:0] sweep_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q  <= 1'b1;
      sweep_done_q    <= 1'b0;
      sweep_session_q <= '0;
    end else if (sweep_active_q) begin
      sweep_session_q <= sweep_session_q + 1'b1;
      if (sweep_session_q == LastSession) begin
        sweep_active_q <= 1'b0;
        sweep_done_q   <= 1'b1;
      end
    end
  end

  assign sweep_done = sweep_done_q;

  // REGISTER WRITES
  logic write_in_range;
  logic write_hit;

  if (SessionWidth > LaneSessionWidth) begin : g_session_range
    assign write_in_range = ~|session_wr.session[SessionWidth-1:LaneSessionWidth];
  end else begin : g_session_full
    assign write_in_range = 1'b1;
  end

  assign write_hit = session_wr.valid && write_in_range && (session_wr.lane == lane_t'(Lane));

  // A write takes two cycles to reach the RAM. A lookup two cycles after a
  // message's eighth beat then sees every write presented before that beat
  // and none presented with it or later, because the 1R1W RAM returns the old
  // word when a read and a write of one address meet.
  logic                        write_valid_s1;
  logic                        write_valid_s2;
  logic [LaneSessionWidth-1:0] write_session_s1;
  logic [LaneSessionWidth-1:0] write_session_s2;
  logic [      EntryWidth-1:0] write_entry_s1;
  logic [      EntryWidth-1:0] write_entry_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
      write_valid_s2 <= 1'b0;
    end else begin
      write_valid_s1 <= write_hit;
      write_valid_s2 <= write_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_hit) begin
      write_session_s1 <= session_wr.session[LaneSessionWidth-1:0];
      write_entry_s1   <= {session_wr.enable, session_wr.account};
    end
    if (write_valid_s1) begin
      write_session_s2 <= write_session_s1;
      write_entry_s2   <= write_entry_s1;
    end
  end

  // TABLE
  logic                        ram_wr_en;
  logic [LaneSessionWidth-1:0] ram_wr_addr;
  logic [      EntryWidth-1:0] ram_wr_data;
  logic [      EntryWidth-1:0] ram_rd_data;

  // The sweep owns the write port until it ends. The register block opens
  // only after init_done, so no register write is lost to it.
  assign ram_wr_en   = sweep_active_q || write_valid_s2;
  assign ram_wr_addr = sweep_active_q ? sweep_session_q : write_session_s2;
  assign ram_wr_data = sweep_active_q ? '0 : write_entry_s2;

  amp_ram_1r1w #(
      .Depth(SessionsPerLane),
      .Width(EntryWidth)
  ) u_table (
      .clk(clk),
      .rd_en(lookup_en),
      .rd_addr(lookup_session),
      .rd_data(ram_rd_data),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  assign {lookup_enable, lookup_account} = ram_rd_data;

endmodule
