// Compare stage and release decision of the sequencer, taken from one snapshot of every lane.
module amp_seq_select
  import amp_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned TsBits = TsWidth,
    parameter int unsigned RankBits = 3
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // snapshot, taken in every cycle and usable when take is high
    input  logic                            take,
    input  logic [ Lanes-1:0]               head_valid,
    input  logic [ Lanes-1:0][  TsBits-1:0] head_ts,
    input  logic [ Lanes-1:0][  TsBits-1:0] watermark,
    input  logic [ Lanes-1:0]               live,
    input  logic [ Lanes-1:0]               may_rejoin,      // enabled and heard since death
    input  logic [ Lanes-1:0][RankBits-1:0] rank_base,       // rank inside the open tie group
    input  logic [ Lanes-1:0][RankBits-1:0] rank_next,       // rank in a new timestamp group
    input  logic                            group_active,
    input  logic [TsBits-1:0]               last_ts,
    input  logic                            time_limit_low,  // tod is inside the hold window
    input  logic [TsBits-1:0]               time_limit,      // tod minus the hold window
    // decision, one cycle after the snapshot
    output logic                            decide,
    output logic [ Lanes-1:0]               winner,
    output logic [ Lanes-1:0]               release_ok,
    output logic [ Lanes-1:0]               late,
    output logic [ Lanes-1:0]               rejoin,
    output logic [ Lanes-1:0]               blocking,
    output logic                            winner_at_last
);

  localparam int unsigned Pairs = Lanes * (Lanes - 1) / 2;
  localparam int unsigned Cross = Lanes * (Lanes - 1);

  // index of the unordered pair i < j
  function automatic int unsigned pair(int unsigned i, int unsigned j);
    return i * Lanes - i * (i + 1) / 2 + j - i - 1;
  endfunction

  // index of the ordered pair i != j
  function automatic int unsigned ordered(int unsigned i, int unsigned j);
    return i * (Lanes - 1) + ((j < i) ? j : j - 1);
  endfunction

  // COMPARE STAGE
  logic                           valid_q;
  logic [Lanes-1:0]               present_q;
  logic [Lanes-1:0]               live_q;
  logic [Lanes-1:0]               may_rejoin_q;
  logic [Lanes-1:0]               time_ok_q;
  logic [Lanes-1:0]               above_last_q;
  logic [Lanes-1:0]               at_last_q;
  logic [Lanes-1:0]               mark_above_last_q;
  logic [Pairs-1:0]               head_less_q;  // head i below head j, for i < j
  logic [Pairs-1:0]               head_equal_q;
  logic [Cross-1:0]               mark_below_q;  // watermark i below head j
  logic [Lanes-1:0][RankBits-1:0] rank_base_q;
  logic [Lanes-1:0][RankBits-1:0] rank_next_q;
  logic                           group_active_q;

  logic [Pairs-1:0]               head_less;
  logic [Pairs-1:0]               head_equal;
  logic [Cross-1:0]               mark_below;
  logic [Lanes-1:0]               time_ok;
  logic [Lanes-1:0]               above_last;
  logic [Lanes-1:0]               at_last;
  logic [Lanes-1:0]               mark_above_last;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      time_ok[i]         = !time_limit_low && head_ts[i] <= time_limit;
      above_last[i]      = head_ts[i] > last_ts;
      at_last[i]         = head_ts[i] == last_ts;
      mark_above_last[i] = watermark[i] > last_ts;
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (i < j) begin
          head_less[pair(i, j)]  = head_ts[i] < head_ts[j];
          head_equal[pair(i, j)] = head_ts[i] == head_ts[j];
        end
        if (i != j) begin
          mark_below[ordered(i, j)] = watermark[i] < head_ts[j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= take;
    end
  end

  // A rejoin decided in this cycle enters the snapshot, because the next decision could find the
  // lane no longer eligible and leave it out of the watermark test.
  always_ff @(posedge clk) begin
    present_q         <= head_valid;
    live_q            <= live | rejoin;
    may_rejoin_q      <= may_rejoin;
    time_ok_q         <= time_ok;
    above_last_q      <= above_last;
    at_last_q         <= at_last;
    mark_above_last_q <= mark_above_last;
    head_less_q       <= head_less;
    head_equal_q      <= head_equal;
    mark_below_q      <= mark_below;
    rank_base_q       <= rank_base;
    rank_next_q       <= rank_next;
    group_active_q    <= group_active;
  end

  // DECISION
  // Heads that continue the open tie group are ranked from the current base, all others from the
  // base the next group will use. A continuing head always sorts first, so the two never meet.
  function automatic logic beats(int unsigned i, int unsigned j);
    logic less;
    logic equal;
    logic rank_less;
    if (i < j) begin
      less  = head_less_q[pair(i, j)];
      equal = head_equal_q[pair(i, j)];
    end else begin
      less  = !head_less_q[pair(j, i)] && !head_equal_q[pair(j, i)];
      equal = head_equal_q[pair(j, i)];
    end
    rank_less = (group_active_q && at_last_q[i]) ? rank_base_q[i] < rank_base_q[j] :
        rank_next_q[i] < rank_next_q[j];
    return less || (equal && rank_less);
  endfunction

  logic [Lanes-1:0] member;  // in the watermark test
  logic [Lanes-1:0] blocked;
  logic [Lanes-1:0] timely;  // winner that only the watermarks can hold back
  logic [Lanes-1:0] below_timely;  // watermark below a timely winner

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      winner[j] = valid_q && present_q[j];
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (i != j) begin
          winner[j] = winner[j] && (!present_q[i] || beats(j, i));
        end
      end
      late[j]   = winner[j] && !live_q[j] && !above_last_q[j];
      timely[j] = winner[j] && time_ok_q[j] && !late[j];
    end

    // A dead lane without a head comes back on a watermark above the last released timestamp,
    // unless that watermark would hold back a timely winner. The winner then goes first, so a
    // lane whose clock crawls cannot revive before the head it blocked.
    for (int unsigned i = 0; i < Lanes; i++) begin
      below_timely[i] = 1'b0;
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (i != j) begin
          below_timely[i] = below_timely[i] || (timely[j] && mark_below_q[ordered(i, j)]);
        end
      end
      rejoin[i] = valid_q && !live_q[i] && may_rejoin_q[i] &&
          (present_q[i] ? above_last_q[i] : mark_above_last_q[i] && !below_timely[i]);
      member[i] = live_q[i] || rejoin[i];
      blocking[i] = below_timely[i] && live_q[i] && !present_q[i];
    end

    for (int unsigned j = 0; j < Lanes; j++) begin
      blocked[j] = 1'b0;
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (i != j) begin
          blocked[j] = blocked[j] || (member[i] && !present_q[i] && mark_below_q[ordered(i, j)]);
        end
      end
      release_ok[j] = timely[j] && !blocked[j];
    end
  end

  assign decide         = valid_q;
  assign winner_at_last = |(winner & at_last_q);

endmodule
