// Order directory: two hashed banks of four ways, a per-lane overflow and a location table.
module amp_order_directory
  import amp_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     sweep_done,
    input  logic                     req_valid,
    input  dir_req_t                 req,
    output logic                     resp_valid,
    output dir_resp_t                resp,
    output logic                     hold,        // a lookup for an add tries a move
    output logic                     relocated,   // an entry moved to its other set
    output logic      [NumLanes-1:0] cam_used
);

  typedef struct packed {
    logic     valid;
    dir_key_t key;
    handle_t  handle;
  } way_entry_t;

  typedef logic [DirWayWidth:0] way_count_t;
  typedef logic [$clog2(DirHoldCycles)-1:0] probe_step_t;

  localparam int unsigned KeyLaneLsb = DirKeyWidth - 3;
  localparam probe_step_t ProbeLast = probe_step_t'(DirHoldCycles - 1);

  // ---------------------------------------------------------------------------
  // INITIALIZATION SWEEP
  // ---------------------------------------------------------------------------
  dir_set_t sweep_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_set_q <= '0;
      sweep_done  <= 1'b0;
    end else if (!sweep_done) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == dir_set_t'(DirSetsPerBank - 1)) begin
        sweep_done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST DECODE
  // ---------------------------------------------------------------------------
  logic lookup_s0;
  logic insert_s0;
  logic delete_s0;
  logic release_s0;

  assign lookup_s0  = req_valid && sweep_done && req.op == DIR_LOOKUP;
  assign insert_s0  = req_valid && sweep_done && req.op == DIR_INSERT;
  assign delete_s0  = req_valid && sweep_done && req.op == DIR_DELETE;
  assign release_s0 = req_valid && sweep_done && req.op == DIR_RELEASE;

  // ---------------------------------------------------------------------------
  // STAGE 1 REGISTERS
  // ---------------------------------------------------------------------------
  // Every request uses the way RAMs one cycle after it arrives, reads and
  // writes alike, so requests in back-to-back cycles never meet on a port and
  // each one sees the writes of all earlier ones.
  logic     lookup_s1;
  logic     insert_s1;
  logic     delete_s1;
  logic     for_add_s1;
  dir_key_t key_s1;
  dir_set_t set0_s1;
  dir_set_t set1_s1;
  dir_loc_t loc_s1;
  handle_t  handle_s1;
  logic     prior_valid_s1;  // a lookup came before this one
  dir_set_t prior_set0_s1;
  dir_set_t prior_set1_s1;
  logic     last_valid_q;
  dir_set_t last_set0_q;
  dir_set_t last_set1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s1    <= 1'b0;
      insert_s1    <= 1'b0;
      delete_s1    <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      lookup_s1 <= lookup_s0;
      insert_s1 <= insert_s0;
      delete_s1 <= delete_s0;
      if (lookup_s0) begin
        last_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_s0 || insert_s0) begin
      key_s1    <= req.key;
      set0_s1   <= req.set0;
      set1_s1   <= req.set1;
      loc_s1    <= req.loc;
      handle_s1 <= req.handle;
    end
    if (lookup_s0) begin
      for_add_s1     <= req.for_add;
      prior_valid_s1 <= last_valid_q;
      prior_set0_s1  <= last_set0_q;
      prior_set1_s1  <= last_set1_q;
      last_set0_q    <= req.set0;
      last_set1_q    <= req.set1;
    end
  end

  // ---------------------------------------------------------------------------
  // LOCATION TABLE
  // ---------------------------------------------------------------------------
  // One entry per handle, written by every insert and every move. A delete
  // reads it here and clears the place it names in stage 1.
  logic     move_write;
  handle_t  move_handle;
  dir_loc_t move_loc;
  dir_loc_t table_loc_s1;

  amp_ram_sp #(
      .Depth(NumOrders),
      .Width($bits(dir_loc_t))
  ) u_table_ram (
      .clk(clk),
      .en(insert_s0 || delete_s0 || move_write),
      .we(insert_s0 || move_write),
      .addr(move_write ? move_handle : req.handle),
      .wdata(move_write ? move_loc : req.loc),
      .rdata(table_loc_s1)
  );

  // ---------------------------------------------------------------------------
  // WAY RAMS
  // ---------------------------------------------------------------------------
  logic                         probe_read;
  dir_set_t                     probe_read_set [DirBanks];
  logic                         move_from_bank;
  logic       [DirWayWidth-1:0] move_from_way;
  dir_set_t                     move_from_set;
  way_entry_t                   move_entry;
  way_entry_t                   way_read_s2    [DirBanks] [DirWays];

  for (genvar bank = 0; bank < DirBanks; bank++) begin : g_bank
    for (genvar way = 0; way < DirWays; way++) begin : g_way
      logic       insert_hit;
      logic       delete_hit;
      logic       move_to_hit;
      logic       move_from_hit;
      logic       ram_en;
      logic       ram_we;
      dir_set_t   ram_addr;
      way_entry_t ram_wdata;

      assign insert_hit = insert_s1 && !loc_s1.cam && loc_s1.bank == 1'(bank)
          && loc_s1.way == DirWayWidth'(way);
      assign delete_hit = delete_s1 && !table_loc_s1.cam && table_loc_s1.bank == 1'(bank)
          && table_loc_s1.way == DirWayWidth'(way);
      assign move_to_hit = move_write && move_loc.bank == 1'(bank)
          && move_loc.way == DirWayWidth'(way);
      assign move_from_hit = move_write && move_from_bank == 1'(bank)
          && move_from_way == DirWayWidth'(way);

      assign ram_we = !sweep_done || insert_hit || delete_hit || move_to_hit || move_from_hit;
      assign ram_en = ram_we || lookup_s1 || probe_read;

      always_comb begin
        ram_wdata = '0;
        if (!sweep_done) begin
          ram_addr = sweep_set_q;
        end else if (insert_hit) begin
          ram_addr  = loc_s1.set;
          ram_wdata = '{valid: 1'b1, key: key_s1, handle: handle_s1};
        end else if (delete_hit) begin
          ram_addr = table_loc_s1.set;
        end else if (move_to_hit) begin
          ram_addr  = move_loc.set;
          ram_wdata = move_entry;
        end else if (move_from_hit) begin
          ram_addr = move_from_set;
        end else if (probe_read) begin
          ram_addr = probe_read_set[bank];
        end else begin
          ram_addr = (bank == 0) ? set0_s1 : set1_s1;
        end
      end

      amp_ram_sp #(
          .Depth(DirSetsPerBank),
          .Width($bits(way_entry_t))
      ) u_way_ram (
          .clk(clk),
          .en(ram_en),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(ram_wdata),
          .rdata(way_read_s2[bank][way])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // OVERFLOW CAM
  // ---------------------------------------------------------------------------
  logic                   cam_hit_s1;
  lane_t                  cam_hit_lane_s1;
  handle_t                cam_hit_handle_s1;
  logic                   probe_reserve;
  lane_t                  probe_lane;
  logic    [NumLanes-1:0] cam_reserved;

  amp_dir_cam u_cam (
      .clk(clk),
      .rst_n(rst_n),
      .insert_en(insert_s0 && req.loc.cam),
      .insert_lane(lane_t'(req.loc.set)),
      .insert_key(req.key),
      .insert_handle(req.handle),
      .delete_en(delete_s1 && table_loc_s1.cam),
      .delete_lane(lane_t'(table_loc_s1.set)),
      .reserve_en(probe_reserve),
      .reserve_lane(probe_lane),
      .release_en(insert_s0 || release_s0),
      .release_lane(lane_t'(req.key[DirKeyWidth-1:KeyLaneLsb])),
      .search_key(key_s1),
      .search_hit(cam_hit_s1),
      .search_lane(cam_hit_lane_s1),
      .search_handle(cam_hit_handle_s1),
      .entry_valid(cam_used),
      .entry_reserved(cam_reserved)
  );

  // ---------------------------------------------------------------------------
  // STAGE 2: KEY COMPARE AND INSERT CHOICE
  // ---------------------------------------------------------------------------
  logic     lookup_s2;
  logic     for_add_s2;
  dir_key_t key_s2;
  dir_set_t set0_s2;
  dir_set_t set1_s2;
  logic     prior_valid_s2;
  dir_set_t prior_set0_s2;
  dir_set_t prior_set1_s2;
  logic     cam_hit_s2;
  lane_t    cam_hit_lane_s2;
  handle_t  cam_hit_handle_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s2 <= 1'b0;
    end else begin
      lookup_s2 <= lookup_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_s1) begin
      for_add_s2        <= for_add_s1;
      key_s2            <= key_s1;
      set0_s2           <= set0_s1;
      set1_s2           <= set1_s1;
      prior_valid_s2    <= prior_valid_s1;
      prior_set0_s2     <= prior_set0_s1;
      prior_set1_s2     <= prior_set1_s1;
      cam_hit_s2        <= cam_hit_s1;
      cam_hit_lane_s2   <= cam_hit_lane_s1;
      cam_hit_handle_s2 <= cam_hit_handle_s1;
    end
  end

  logic       [    DirWays-1:0] way_valid_s2   [DirBanks];
  logic       [    DirWays-1:0] way_match_s2   [DirBanks];
  way_count_t                   way_count_s2   [DirBanks];
  logic                         hit_s2;
  handle_t                      hit_handle_s2;
  dir_loc_t                     hit_loc_s2;
  logic                         insert_bank_s2;
  logic       [    DirWays-1:0] insert_free_s2;
  logic       [DirWayWidth-1:0] insert_way_s2;
  logic                         sets_full_s2;
  lane_t                        lane_s2;
  logic                         cam_free_s2;
  logic                         relocate_s2;

  always_comb begin
    for (int unsigned bank = 0; bank < DirBanks; bank++) begin
      way_count_s2[bank] = '0;
      for (int unsigned way = 0; way < DirWays; way++) begin
        way_valid_s2[bank][way] = way_read_s2[bank][way].valid;
        way_match_s2[bank][way] = way_read_s2[bank][way].valid
            && way_read_s2[bank][way].key == key_s2;
        way_count_s2[bank] = way_count_s2[bank] + way_count_t'(way_valid_s2[bank][way]);
      end
    end
  end

  // hit: keys are unique, so at most one way or entry matches
  always_comb begin
    hit_s2        = cam_hit_s2;
    hit_handle_s2 = cam_hit_handle_s2;
    hit_loc_s2    = '{cam: 1'b1, bank: 1'b0, way: '0, set: dir_set_t'(cam_hit_lane_s2)};
    for (int unsigned bank = 0; bank < DirBanks; bank++) begin
      for (int unsigned way = 0; way < DirWays; way++) begin
        if (way_match_s2[bank][way]) begin
          hit_s2 = 1'b1;
          hit_handle_s2 = way_read_s2[bank][way].handle;
          hit_loc_s2 = '{
              cam: 1'b0,
              bank: 1'(bank),
              way: DirWayWidth'(way),
              set: (bank == 0) ? set0_s2 : set1_s2
          };
        end
      end
    end
  end

  // insert place: fewer valid ways, bank 0 on a tie, then the lowest free way
  assign insert_bank_s2 = way_count_s2[1] < way_count_s2[0];
  assign insert_free_s2 = insert_bank_s2 ? ~way_valid_s2[1] : ~way_valid_s2[0];
  assign sets_full_s2   = way_count_s2[0] == way_count_t'(DirWays)
      && way_count_s2[1] == way_count_t'(DirWays);

  always_comb begin
    insert_way_s2 = '0;
    for (int way = DirWays - 1; way >= 0; way--) begin
      if (insert_free_s2[way]) begin
        insert_way_s2 = DirWayWidth'(way);
      end
    end
  end

  // The CAM state is read one cycle before the response, so a reservation made
  // by the previous lookup is already visible.
  assign lane_s2     = lane_t'(key_s2[DirKeyWidth-1:KeyLaneLsb]);
  assign cam_free_s2 = !cam_used[lane_s2] && !cam_reserved[lane_s2];
  assign relocate_s2 = lookup_s2 && for_add_s2 && !hit_s2 && sets_full_s2;

  dir_resp_t resp_s2;

  always_comb begin
    resp_s2.hit     = hit_s2;
    resp_s2.handle  = hit_handle_s2;
    resp_s2.hit_loc = hit_loc_s2;
    resp_s2.full    = !hit_s2 && sets_full_s2 && !cam_free_s2;
    if (sets_full_s2) begin
      resp_s2.insert_loc = '{cam: 1'b1, bank: 1'b0, way: '0, set: dir_set_t'(lane_s2)};
    end else begin
      resp_s2.insert_loc = '{
          cam: 1'b0,
          bank: insert_bank_s2,
          way: insert_way_s2,
          set: insert_bank_s2 ? set1_s2 : set0_s2
      };
    end
  end

  // ---------------------------------------------------------------------------
  // RELOCATION PROBE
  // ---------------------------------------------------------------------------
  // An add that finds both sets full holds the requester for DirHoldCycles
  // cycles. Step 0 hashes the eight residents into their other bank, steps 1
  // to 4 read four of those sets in each bank, and step 6 moves the first
  // resident whose other set has a free way. The set the lookup before this one
  // looked up in that bank is never a target, since its insert or delete may
  // still be on the way.
  probe_step_t               probe_step_q;
  way_entry_t                resident_q          [DirBanks] [DirWays];
  dir_set_t                  alternate_set       [DirBanks] [DirWays];
  logic        [DirWays-1:0] alternate_free_q    [DirBanks] [DirWays];
  dir_set_t                  probe_set_q         [DirBanks];
  logic                      probe_cam_free_q;
  logic                      probe_prior_valid_q;
  dir_set_t                  probe_prior_set_q   [DirBanks];
  logic                      probe_done;

  assign probe_done = hold && probe_step_q == ProbeLast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold         <= 1'b0;
      probe_step_q <= '0;
    end else if (relocate_s2) begin
      hold         <= 1'b1;
      probe_step_q <= '0;
    end else if (hold) begin
      hold         <= !probe_done;
      probe_step_q <= probe_step_q + 1'b1;
    end
  end

  // Every add takes a copy of the residents, so the wide enables do not wait
  // for the key compare.
  logic add_s2;

  assign add_s2 = lookup_s2 && for_add_s2;

  always_ff @(posedge clk) begin
    if (add_s2) begin
      resident_q           <= way_read_s2;
      probe_set_q[0]       <= set0_s2;
      probe_set_q[1]       <= set1_s2;
      probe_lane           <= lane_s2;
      probe_cam_free_q     <= cam_free_s2;
      probe_prior_valid_q  <= prior_valid_s2;
      probe_prior_set_q[0] <= prior_set0_s2;
      probe_prior_set_q[1] <= prior_set1_s2;
    end
  end

  // other-bank set of each resident, in flops from step 1
  for (genvar bank = 0; bank < DirBanks; bank++) begin : g_alternate
    for (genvar way = 0; way < DirWays; way++) begin : g_way
      amp_dir_hash #(
          .Poly((bank == 0) ? DirHashPoly1 : DirHashPoly0)
      ) u_hash (
          .clk(clk),
          .key_valid_s0(add_s2),
          .key_s0(way_read_s2[bank][way].key),
          .partial_valid_s1(hold && probe_step_q == '0),
          .set_s2(alternate_set[bank][way])
      );
    end
  end

  // Read k in step k + 1 serves resident k of each bank, whose other set lies
  // in the opposite bank. Its valid bits arrive in step k + 2.
  logic [DirWayWidth-1:0] read_index;
  logic [DirWayWidth-1:0] capture_index;
  logic                   probe_capture;

  assign read_index = DirWayWidth'(probe_step_q - 1'b1);
  assign capture_index = DirWayWidth'(probe_step_q - 2'd2);
  assign probe_read    = hold && probe_step_q >= probe_step_t'(1)
      && probe_step_q <= probe_step_t'(DirWays);
  assign probe_capture = hold && probe_step_q >= probe_step_t'(2)
      && probe_step_q <= probe_step_t'(DirWays + 1);

  always_comb begin
    for (int unsigned bank = 0; bank < DirBanks; bank++) begin
      probe_read_set[bank] = alternate_set[1-bank][read_index];
    end
  end

  always_ff @(posedge clk) begin
    if (probe_capture) begin
      for (int unsigned bank = 0; bank < DirBanks; bank++) begin
        alternate_free_q[bank][capture_index] <= ~way_valid_s2[1-bank];
      end
    end
  end

  // move choice: bank 0 ways 0 to 3, then bank 1 ways 0 to 3
  logic [DirWays-1:0] movable[DirBanks];

  always_comb begin
    for (int unsigned bank = 0; bank < DirBanks; bank++) begin
      for (int unsigned way = 0; way < DirWays; way++) begin
        movable[bank][way] = alternate_free_q[bank][way] != '0 && !(probe_prior_valid_q
            && alternate_set[bank][way] == probe_prior_set_q[1-bank]);
      end
    end
  end

  logic                   move_found;
  logic [DirWayWidth-1:0] move_to_way;

  always_comb begin
    move_found     = 1'b0;
    move_from_bank = 1'b0;
    move_from_way  = '0;
    for (int bank = DirBanks - 1; bank >= 0; bank--) begin
      for (int way = DirWays - 1; way >= 0; way--) begin
        if (movable[bank][way]) begin
          move_found     = 1'b1;
          move_from_bank = 1'(bank);
          move_from_way  = DirWayWidth'(way);
        end
      end
    end
  end

  always_comb begin
    move_to_way = '0;
    for (int way = DirWays - 1; way >= 0; way--) begin
      if (alternate_free_q[move_from_bank][move_from_way][way]) begin
        move_to_way = DirWayWidth'(way);
      end
    end
  end

  assign move_write = probe_done && move_found;
  assign move_entry = resident_q[move_from_bank][move_from_way];
  assign move_handle = move_entry.handle;
  assign move_from_set = probe_set_q[move_from_bank];
  assign move_loc = '{
          cam: 1'b0,
          bank: !move_from_bank,
          way: move_to_way,
          set: alternate_set[move_from_bank][move_from_way]
      };
  assign probe_reserve = probe_done && !move_found && probe_cam_free_q;

  dir_resp_t resp_probe;

  always_comb begin
    resp_probe = '0;
    resp_probe.full = !move_found && !probe_cam_free_q;
    if (move_found) begin
      resp_probe.insert_loc = '{
          cam: 1'b0,
          bank: move_from_bank,
          way: move_from_way,
          set: move_from_set
      };
    end else begin
      resp_probe.insert_loc = '{cam: 1'b1, bank: 1'b0, way: '0, set: dir_set_t'(probe_lane)};
    end
  end

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
      relocated  <= 1'b0;
    end else begin
      resp_valid <= (lookup_s2 && !relocate_s2) || probe_done;
      relocated  <= move_write;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_done) begin
      resp <= resp_probe;
    end else if (lookup_s2 && !relocate_s2) begin
      resp <= resp_s2;
    end
  end

endmodule
