// Overflow entries of the order directory, one per lane, in flops.
module amp_dir_cam
  import amp_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // insert and delete of one lane's entry
    input  logic                    insert_en,
    input  lane_t                   insert_lane,
    input  dir_key_t                insert_key,
    input  handle_t                 insert_handle,
    input  logic                    delete_en,
    input  lane_t                   delete_lane,
    // place reservations of lookups for adds
    input  logic                    reserve_en,
    input  lane_t                   reserve_lane,
    input  logic                    release_en,
    input  lane_t                   release_lane,
    // search over every entry
    input  dir_key_t                search_key,
    output logic                    search_hit,
    output lane_t                   search_lane,
    output handle_t                 search_handle,
    // entry status
    output logic     [NumLanes-1:0] entry_valid,
    output logic     [NumLanes-1:0] entry_reserved
);

  dir_key_t entry_key[NumLanes];
  handle_t entry_handle[NumLanes];

  // ---------------------------------------------------------------------------
  // ENTRIES
  // ---------------------------------------------------------------------------
  // A reservation set in the same cycle as a release of that lane wins, because
  // the lookup that sets it is younger than the event that releases. A delete
  // lands one cycle after its request and may meet the insert of the next
  // request, which is younger and wins.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_entry
    logic insert_hit;
    logic delete_hit;

    assign insert_hit = insert_en && insert_lane == lane_t'(lane);
    assign delete_hit = delete_en && delete_lane == lane_t'(lane);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid[lane]    <= 1'b0;
        entry_reserved[lane] <= 1'b0;
      end else begin
        if (insert_hit) begin
          entry_valid[lane] <= 1'b1;
        end else if (delete_hit) begin
          entry_valid[lane] <= 1'b0;
        end
        if (reserve_en && reserve_lane == lane_t'(lane)) begin
          entry_reserved[lane] <= 1'b1;
        end else if (release_en && release_lane == lane_t'(lane)) begin
          entry_reserved[lane] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (insert_hit) begin
        entry_key[lane]    <= insert_key;
        entry_handle[lane] <= insert_handle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEARCH
  // ---------------------------------------------------------------------------
  logic [NumLanes-1:0] match;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_match
    assign match[lane] = entry_valid[lane] && entry_key[lane] == search_key;
  end

  always_comb begin
    search_lane   = '0;
    search_handle = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (match[lane]) begin
        search_lane   = lane_t'(lane);
        search_handle = entry_handle[lane];
      end
    end
  end

  assign search_hit = |match;

endmodule
