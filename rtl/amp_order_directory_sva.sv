// Bound checks of the order directory: request rules, latency, holds and entry uniqueness.
`ifndef SYNTHESIS
module amp_order_directory_sva
  import amp_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sweep_done,
    input logic                    req_valid,
    input dir_op_e                 req_op,
    input logic                    req_for_add,
    input logic                    req_loc_cam,
    input dir_set_t                req_loc_set,
    input logic     [         2:0] req_key_lane,
    input logic                    resp_valid,
    input logic                    resp_hit,
    input logic                    resp_full,
    input logic                    hold,
    input logic                    relocated,
    input logic     [NumLanes-1:0] cam_used,
    input logic     [NumLanes-1:0] cam_reserved,
    input logic     [ DirWays-1:0] way_match_s2[DirBanks],
    input logic                    cam_hit_s2,
    input logic                    lookup_s2
);

  logic lookup_s0;
  logic add_lookup_s0;

  assign lookup_s0     = req_valid && req_op == DIR_LOOKUP;
  assign add_lookup_s0 = lookup_s0 && req_for_add;

  // REQUESTS
  a_no_request_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> !req_valid);

  a_sweep_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |=> sweep_done);

  a_known_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_op inside {DIR_NOP, DIR_LOOKUP, DIR_INSERT, DIR_DELETE, DIR_RELEASE});

  a_cam_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_op == DIR_INSERT && req_loc_cam
      |-> 32'(req_loc_set) < NumLanes && !cam_used[lane_t'(req_loc_set)]);

  a_cam_insert_own_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_op == DIR_INSERT && req_loc_cam
      |-> req_key_lane == 3'(lane_t'(req_loc_set)));

  a_no_request_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !req_valid);

  a_no_lookup_behind_add :
  assert property (@(posedge clk) disable iff (!rst_n) add_lookup_s0 |=> !lookup_s0 [* 2]);

  // RESPONSE
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_s0 |-> ##DirLookupLatency (resp_valid != hold));

  a_response_only_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid && !$past(
      hold
  ) |-> $past(
      lookup_s0, DirLookupLatency
  ));

  // HOLD
  a_hold_after_add :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      hold
  ) |-> $past(
      add_lookup_s0, DirLookupLatency
  ));

  a_hold_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      hold
  ) |-> hold [* DirHoldCycles] ##1 !hold && resp_valid);

  a_no_response_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !resp_valid);

  a_relocated_with_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      relocated |-> resp_valid && !resp_full && $past(
      hold
  ));

  a_full_not_hit :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid && resp_full |-> !resp_hit);

  // ENTRIES
  a_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_s2 |-> $countones(
      {way_match_s2[0], way_match_s2[1], cam_hit_s2}
  ) <= 1);

  a_reserved_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) (cam_used & cam_reserved) == '0);

endmodule

bind amp_order_directory amp_order_directory_sva u_amp_order_directory_sva (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_done(sweep_done),
    .req_valid(req_valid),
    .req_op(req.op),
    .req_for_add(req.for_add),
    .req_loc_cam(req.loc.cam),
    .req_loc_set(req.loc.set),
    .req_key_lane(req.key[DirKeyWidth-1-:3]),
    .resp_valid(resp_valid),
    .resp_hit(resp.hit),
    .resp_full(resp.full),
    .hold(hold),
    .relocated(relocated),
    .cam_used(cam_used),
    .cam_reserved(cam_reserved),
    .way_match_s2(way_match_s2),
    .cam_hit_s2(cam_hit_s2),
    .lookup_s2(lookup_s2)
);
`endif
