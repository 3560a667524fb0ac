// Overflow entries of the order directory, one per lane, in flops.
module amp_dir_cam
  import amp_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // insert or delete of one lane's entry
    input  logic                    write_en,
    input  logic                    write_insert,
    input  lane_t                   write_lane,
    input  dir_key_t                write_key,
    input  handle_t                 write_handle,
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
  // the lookup that sets it is younger than the event that releases.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_entry
    logic write_hit;

    assign write_hit = write_en && write_lane == lane_t'(lane);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid[lane]    <= 1'b0;
        entry_reserved[lane] <= 1'b0;
      end else begin
        if (write_hit) begin
          entry_valid[lane] <= write_insert;
        end
        if (reserve_en && reserve_lane == lane_t'(lane)) begin
          entry_reserved[lane] <= 1'b1;
        end else if (release_en && release_lane == lane_t'(lane)) begin
          entry_reserved[lane] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write_hit && write_insert) begin
        entry_key[lane]    <= write_key;
        entry_handle[lane] <= write_handle;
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
