// Order directory: two hashed banks of four single-port ways and a per-lane overflow.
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
    output logic      [NumLanes-1:0] cam_used
);

  typedef struct packed {
    logic     valid;
    dir_key_t key;
    handle_t  handle;
  } way_entry_t;

  typedef logic [DirWayWidth:0] way_count_t;

  localparam int unsigned KeyLaneLsb = DirKeyWidth - 3;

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
  logic way_write_s0;
  logic cam_write_s0;

  assign lookup_s0    = req_valid && sweep_done && req.op == DIR_LOOKUP;
  assign insert_s0    = req_valid && sweep_done && req.op == DIR_INSERT;
  assign delete_s0    = req_valid && sweep_done && req.op == DIR_DELETE;
  assign release_s0   = req_valid && sweep_done && req.op == DIR_RELEASE;
  assign way_write_s0 = (insert_s0 || delete_s0) && !req.loc.cam;
  assign cam_write_s0 = (insert_s0 || delete_s0) && req.loc.cam;

  // ---------------------------------------------------------------------------
  // WAY RAMS
  // ---------------------------------------------------------------------------
  // A lookup reads all eight ways. A write touches one way only, and a lookup in
  // the next cycle reads the written word from the RAM itself.
  way_entry_t way_write_data;
  way_entry_t way_read_s1[DirBanks][DirWays];

  always_comb begin
    way_write_data = '0;
    if (sweep_done && insert_s0) begin
      way_write_data.valid  = 1'b1;
      way_write_data.key    = req.key;
      way_write_data.handle = req.handle;
    end
  end

  for (genvar bank = 0; bank < DirBanks; bank++) begin : g_bank
    for (genvar way = 0; way < DirWays; way++) begin : g_way
      logic     write_hit;
      logic     ram_en;
      logic     ram_we;
      dir_set_t ram_addr;

      assign write_hit = way_write_s0 && req.loc.bank == 1'(bank)
          && req.loc.way == DirWayWidth'(way);
      assign ram_en = !sweep_done || lookup_s0 || write_hit;
      assign ram_we = !sweep_done || write_hit;

      always_comb begin
        if (!sweep_done) begin
          ram_addr = sweep_set_q;
        end else if (write_hit) begin
          ram_addr = req.loc.set;
        end else begin
          ram_addr = (bank == 0) ? req.set0 : req.set1;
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
          .wdata(way_write_data),
          .rdata(way_read_s1[bank][way])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // OVERFLOW CAM
  // ---------------------------------------------------------------------------
  logic                    lookup_s1;
  logic                    for_add_s1;
  dir_key_t                key_s1;
  dir_set_t                set0_s1;
  dir_set_t                set1_s1;
  logic                    cam_hit_s1;
  lane_t                   cam_hit_lane_s1;
  handle_t                 cam_hit_handle_s1;
  logic                    reserve_s2;
  lane_t                   lane_s2;
  logic     [NumLanes-1:0] cam_reserved;

  amp_dir_cam u_cam (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(cam_write_s0),
      .write_insert(insert_s0),
      .write_lane(lane_t'(req.loc.set)),
      .write_key(req.key),
      .write_handle(req.handle),
      .reserve_en(reserve_s2),
      .reserve_lane(lane_s2),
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
  // STAGE 1: KEY COMPARE AND INSERT CHOICE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s1 <= 1'b0;
    end else begin
      lookup_s1 <= lookup_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_s0) begin
      for_add_s1 <= req.for_add;
      key_s1     <= req.key;
      set0_s1    <= req.set0;
      set1_s1    <= req.set1;
    end
  end

  logic       [    DirWays-1:0] way_valid_s1   [DirBanks];
  logic       [    DirWays-1:0] way_match_s1   [DirBanks];
  way_count_t                   way_count_s1   [DirBanks];
  logic                         hit_s1;
  handle_t                      hit_handle_s1;
  dir_loc_t                     hit_loc_s1;
  logic                         insert_bank_s1;
  logic       [    DirWays-1:0] insert_free_s1;
  logic       [DirWayWidth-1:0] insert_way_s1;
  logic                         sets_full_s1;

  always_comb begin
    for (int unsigned bank = 0; bank < DirBanks; bank++) begin
      way_count_s1[bank] = '0;
      for (int unsigned way = 0; way < DirWays; way++) begin
        way_valid_s1[bank][way] = way_read_s1[bank][way].valid;
        way_match_s1[bank][way] = way_read_s1[bank][way].valid
            && way_read_s1[bank][way].key == key_s1;
        way_count_s1[bank] = way_count_s1[bank] + way_count_t'(way_valid_s1[bank][way]);
      end
    end
  end

  // hit: keys are unique, so at most one way or entry matches
  always_comb begin
    hit_s1        = cam_hit_s1;
    hit_handle_s1 = cam_hit_handle_s1;
    hit_loc_s1    = '{cam: 1'b1, bank: 1'b0, way: '0, set: dir_set_t'(cam_hit_lane_s1)};
    for (int unsigned bank = 0; bank < DirBanks; bank++) begin
      for (int unsigned way = 0; way < DirWays; way++) begin
        if (way_match_s1[bank][way]) begin
          hit_s1 = 1'b1;
          hit_handle_s1 = way_read_s1[bank][way].handle;
          hit_loc_s1 = '{
              cam: 1'b0,
              bank: 1'(bank),
              way: DirWayWidth'(way),
              set: (bank == 0) ? set0_s1 : set1_s1
          };
        end
      end
    end
  end

  // insert place: fewer valid ways, bank 0 on a tie, then the lowest free way
  assign insert_bank_s1 = way_count_s1[1] < way_count_s1[0];
  assign insert_free_s1 = insert_bank_s1 ? ~way_valid_s1[1] : ~way_valid_s1[0];
  assign sets_full_s1   = way_count_s1[0] == way_count_t'(DirWays)
      && way_count_s1[1] == way_count_t'(DirWays);

  always_comb begin
    insert_way_s1 = '0;
    for (int way = DirWays - 1; way >= 0; way--) begin
      if (insert_free_s1[way]) begin
        insert_way_s1 = DirWayWidth'(way);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: OVERFLOW PLACE AND RESERVATION
  // ---------------------------------------------------------------------------
  logic     lookup_s2;
  logic     for_add_s2;
  logic     hit_s2;
  handle_t  hit_handle_s2;
  dir_loc_t hit_loc_s2;
  logic     sets_full_s2;
  dir_loc_t way_loc_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s2 <= 1'b0;
    end else begin
      lookup_s2 <= lookup_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_s1) begin
      for_add_s2 <= for_add_s1;
      lane_s2 <= lane_t'(key_s1[DirKeyWidth-1:KeyLaneLsb]);
      hit_s2 <= hit_s1;
      hit_handle_s2 <= hit_handle_s1;
      hit_loc_s2 <= hit_loc_s1;
      sets_full_s2 <= sets_full_s1;
      way_loc_s2 <= '{
          cam: 1'b0,
          bank: insert_bank_s1,
          way: insert_way_s1,
          set: insert_bank_s1 ? set1_s1 : set0_s1
      };
    end
  end

  // The CAM state is read here, one cycle before the response, so a reservation
  // made by the previous lookup is already visible.
  logic      cam_free_s2;
  dir_resp_t resp_s2;

  assign cam_free_s2 = !cam_used[lane_s2] && !cam_reserved[lane_s2];
  assign reserve_s2  = lookup_s2 && for_add_s2 && !hit_s2 && sets_full_s2 && cam_free_s2;

  always_comb begin
    resp_s2.hit     = hit_s2;
    resp_s2.handle  = hit_handle_s2;
    resp_s2.hit_loc = hit_loc_s2;
    resp_s2.full    = !hit_s2 && sets_full_s2 && !cam_free_s2;
    if (sets_full_s2) begin
      resp_s2.insert_loc = '{cam: 1'b1, bank: 1'b0, way: '0, set: dir_set_t'(lane_s2)};
    end else begin
      resp_s2.insert_loc = way_loc_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
    end else begin
      resp_valid <= lookup_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_s2) begin
      resp <= resp_s2;
    end
  end

endmodule
