// Bound checks of the order directory: request rules, latency and entry uniqueness.
`ifndef SYNTHESIS
module amp_order_directory_sva
  import amp_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sweep_done,
    input logic                    req_valid,
    input dir_op_e                 req_op,
    input logic                    req_loc_cam,
    input dir_set_t                req_loc_set,
    input logic     [         2:0] req_key_lane,
    input logic                    resp_valid,
    input logic                    resp_hit,
    input logic                    resp_full,
    input logic     [NumLanes-1:0] cam_used,
    input logic     [NumLanes-1:0] cam_reserved,
    input logic     [ DirWays-1:0] way_match_s1[DirBanks],
    input logic                    cam_hit_s1,
    input logic                    lookup_s1
);

  logic lookup_s0;

  assign lookup_s0 = req_valid && req_op == DIR_LOOKUP;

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

  // RESPONSE
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_s0 |-> ##DirLookupLatency resp_valid);

  a_response_only_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> $past(
      lookup_s0, DirLookupLatency
  ));

  a_full_not_hit :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid && resp_full |-> !resp_hit);

  // ENTRIES
  a_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_s1 |-> $countones(
      {way_match_s1[0], way_match_s1[1], cam_hit_s1}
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
    .req_loc_cam(req.loc.cam),
    .req_loc_set(req.loc.set),
    .req_key_lane(req.key[DirKeyWidth-1-:3]),
    .resp_valid(resp_valid),
    .resp_hit(resp.hit),
    .resp_full(resp.full),
    .cam_used(cam_used),
    .cam_reserved(cam_reserved),
    .way_match_s1(way_match_s1),
    .cam_hit_s1(cam_hit_s1),
    .lookup_s1(lookup_s1)
);
`endif
