// Session lists, engine session table and per-lane session bitmap of the order store.
module amp_store_session
  import amp_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    output logic            sweep_done,
    input  logic            sess_valid,
    output logic            sess_ready,
    input  session_req_t    sess_req,
    output logic            sess_idle,
    input  logic            open_rd_en,
    input  gsession_t       open_rd_session,
    output logic            open_rd_data,
    input  logic            snext_rd_en,
    input  handle_t         snext_rd_addr,
    output session_link_t   snext_rd_data,
    input  logic            stab_rd_en,
    input  gsession_t       stab_rd_session,
    output session_entry_t  stab_rd_data,
    input  logic            lane_rd_en,
    input  lane_word_addr_t lane_rd_addr,
    output lane_word_rd_t   lane_rd_data
);

  localparam int unsigned SessionCount = 2 ** GlobalSessionWidth;
  localparam int unsigned BitmapBitWidth = $clog2(SessionWordBits);
  localparam int unsigned BitmapDepth = 2 ** $bits(lane_word_addr_t);

  typedef lane_word_addr_t lane_addr_t;
  typedef logic [SessionWordBits-1:0] lane_flags_t;

  // one word per lane and group of sessions: open flags and order-holding flags
  typedef struct packed {
    lane_flags_t open_flags;
    lane_flags_t order_flags;
  } lane_word_t;

  // table word: the entry plus the tail's scope, so an append needs no link read
  typedef struct packed {
    session_entry_t fields;
    instr_t         tail_instrument;
    logic           tail_side;
  } stab_word_t;

  // pending writes of one request
  typedef struct packed {
    gsession_t     stab_addr;
    stab_word_t    stab_data;
    logic          snext_we;
    handle_t       snext_addr;
    session_link_t snext_data;
    logic          sprev_we;
    handle_t       sprev_addr;
    session_link_t sprev_data;
    logic          lane_we;
    lane_addr_t    lane_addr;
    lane_word_t    lane_data;
  } pending_write_t;

  function automatic lane_addr_t lane_addr_of(input gsession_t session);
    logic [LaneSessionWidth-1:0] local_session;
    lane_t lane;
    local_session = session[LaneSessionWidth-1:0];
    lane = session[GlobalSessionWidth-1:LaneSessionWidth];
    return {lane, SessionWordWidth'((LaneSessionWidth + 1)'(local_session) >> BitmapBitWidth)};
  endfunction

  function automatic lane_flags_t lane_flag_of(input logic [BitmapBitWidth-1:0] index);
    return lane_flags_t'(1) << index;
  endfunction

  // ---------------------------------------------------------------------------
  // INITIALIZATION SWEEP
  // ---------------------------------------------------------------------------
  logic      sweep_active_q;
  gsession_t sweep_addr_q;

  assign sweep_done = !sweep_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_addr_q   <= '0;
    end else if (sweep_active_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == gsession_t'(SessionCount - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST QUEUE
  // ---------------------------------------------------------------------------
  logic               queue_in_valid;
  logic               queue_in_ready;
  logic               queue_valid;
  logic               queue_pop;
  session_req_t       queue_req;
  logic         [1:0] queue_count;

  assign queue_in_valid = sess_valid && sweep_done;
  assign sess_ready = queue_in_ready && sweep_done;

  amp_fifo #(
      .Width($bits(session_req_t)),
      .Depth(2)
  ) u_request_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_in_valid),
      .in_ready(queue_in_ready),
      .in_data(sess_req),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_req),
      .count(queue_count)
  );

  // ---------------------------------------------------------------------------
  // STAGE CONTROL
  // ---------------------------------------------------------------------------
  // A walk read takes the link, table and lane word ports for its cycle, so
  // the unit neither issues nor writes then; the read stage keeps its data
  // meanwhile. Walk reads therefore never wait, and the unit loses at most the
  // cycles the walker reads in.
  logic           walk_read;
  logic           issue;
  logic           read_valid_q;
  logic           read_fresh_q;
  session_req_t   read_req_q;
  logic           write_valid_q;
  pending_write_t write_q;
  logic           write_go;
  logic           read_advance;
  pending_write_t read_write;

  assign walk_read = snext_rd_en || stab_rd_en || lane_rd_en;
  assign issue = queue_valid && !write_valid_q && !walk_read && sweep_done;
  assign queue_pop = issue;
  assign write_go = write_valid_q && !walk_read;
  assign read_advance = read_valid_q && (!write_valid_q || write_go);
  assign sess_idle = sweep_done && (queue_count == '0) && !read_valid_q && !write_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      read_fresh_q  <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      read_fresh_q <= issue;
      if (issue) begin
        read_valid_q <= 1'b1;
      end else if (read_advance) begin
        read_valid_q <= 1'b0;
      end
      if (read_advance) begin
        write_valid_q <= 1'b1;
      end else if (write_go) begin
        write_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_req_q <= queue_req;
    end
    if (read_advance) begin
      write_q <= read_write;
    end
  end

  // ---------------------------------------------------------------------------
  // RAMS
  // ---------------------------------------------------------------------------
  logic          stab_en;
  logic          stab_we;
  gsession_t     stab_addr;
  stab_word_t    stab_wdata;
  stab_word_t    stab_rdata;
  logic          snext_en;
  logic          snext_we;
  handle_t       snext_addr;
  session_link_t snext_wdata;
  session_link_t snext_rdata;
  logic          sprev_en;
  logic          sprev_we;
  handle_t       sprev_addr;
  session_link_t sprev_wdata;
  session_link_t sprev_rdata;
  logic          lane_en;
  logic          lane_we;
  lane_addr_t    lane_addr;
  lane_word_t    lane_rdata;
  logic          issue_link;
  logic          issue_unlink;

  assign issue_link   = issue && (queue_req.op == SESS_LINK);
  assign issue_unlink = issue && (queue_req.op == SESS_UNLINK);

  // session table
  always_comb begin
    stab_en = 1'b0;
    stab_we = 1'b0;
    stab_addr = queue_req.session;
    stab_wdata = write_q.stab_data;
    if (!sweep_done) begin
      stab_en = 1'b1;
      stab_we = 1'b1;
      stab_addr = sweep_addr_q;
      stab_wdata = '0;
    end else if (stab_rd_en) begin
      stab_en   = 1'b1;
      stab_addr = stab_rd_session;
    end else if (write_go) begin
      stab_en   = 1'b1;
      stab_we   = 1'b1;
      stab_addr = write_q.stab_addr;
    end else if (issue) begin
      stab_en = 1'b1;
    end
  end

  // session next links; an append writes its own word while the table is read
  always_comb begin
    snext_en = 1'b0;
    snext_we = 1'b0;
    snext_addr = queue_req.handle;
    snext_wdata = '{ptr: '0, instrument: queue_req.instrument, side: queue_req.side};
    if (snext_rd_en) begin
      snext_en   = 1'b1;
      snext_addr = snext_rd_addr;
    end else if (write_go) begin
      snext_en = write_q.snext_we;
      snext_we = 1'b1;
      snext_addr = write_q.snext_addr;
      snext_wdata = write_q.snext_data;
    end else if (issue_link) begin
      snext_en = 1'b1;
      snext_we = 1'b1;
    end else if (issue_unlink) begin
      snext_en = 1'b1;
    end
  end

  // session prev links
  always_comb begin
    sprev_en = 1'b0;
    sprev_we = 1'b0;
    sprev_addr = queue_req.handle;
    sprev_wdata = write_q.sprev_data;
    if (write_go) begin
      sprev_en   = write_q.sprev_we;
      sprev_we   = 1'b1;
      sprev_addr = write_q.sprev_addr;
    end else if (issue_unlink) begin
      sprev_en = 1'b1;
    end
  end

  // lane words, whose halves read as zero until written and while no session
  // of the word holds orders
  always_comb begin
    lane_en   = 1'b0;
    lane_we   = 1'b0;
    lane_addr = lane_addr_of(queue_req.session);
    if (lane_rd_en) begin
      lane_en   = 1'b1;
      lane_addr = lane_rd_addr;
    end else if (write_go) begin
      lane_en   = write_q.lane_we;
      lane_we   = 1'b1;
      lane_addr = write_q.lane_addr;
    end else if (issue) begin
      lane_en = 1'b1;
    end
  end

  amp_ram_sp #(
      .Depth(SessionCount),
      .Width($bits(stab_word_t))
  ) u_table_ram (
      .clk(clk),
      .en(stab_en),
      .we(stab_we),
      .addr(stab_addr),
      .wdata(stab_wdata),
      .rdata(stab_rdata)
  );

  amp_ram_sp #(
      .Depth(NumOrders),
      .Width($bits(session_link_t))
  ) u_next_ram (
      .clk(clk),
      .en(snext_en),
      .we(snext_we),
      .addr(snext_addr),
      .wdata(snext_wdata),
      .rdata(snext_rdata)
  );

  amp_ram_sp #(
      .Depth(NumOrders),
      .Width($bits(session_link_t))
  ) u_prev_ram (
      .clk(clk),
      .en(sprev_en),
      .we(sprev_we),
      .addr(sprev_addr),
      .wdata(sprev_wdata),
      .rdata(sprev_rdata)
  );

  amp_ram_sp #(
      .Depth(BitmapDepth),
      .Width($bits(lane_word_t))
  ) u_lane_ram (
      .clk(clk),
      .en(lane_en),
      .we(lane_we),
      .addr(lane_addr),
      .wdata(write_q.lane_data),
      .rdata(lane_rdata)
  );

  assign snext_rd_data = snext_rdata;
  assign stab_rd_data  = stab_rdata.fields;

  // ---------------------------------------------------------------------------
  // READ STAGE
  // ---------------------------------------------------------------------------
  // Data comes from the RAM outputs the cycle after the issue and from the
  // held copy after that. The pending write of the previous request is
  // forwarded by session, handle and bitmap word, because it lands after
  // this request's reads.
  logic [BitmapDepth-1:0] summary_q;  // a session of the word holds orders
  logic [BitmapDepth-1:0] open_written_q;  // open flags of the word written since reset
  stab_word_t    held_stab_q;
  session_link_t held_next_q;
  session_link_t held_prev_q;
  lane_word_t    held_lane_q;
  stab_word_t    cur_stab;
  session_link_t cur_next;
  session_link_t cur_prev;
  lane_word_t    cur_lane;
  lane_addr_t    read_lane_addr;
  logic [BitmapBitWidth-1:0] read_flag_index;

  assign read_lane_addr  = lane_addr_of(read_req_q.session);
  assign read_flag_index = read_req_q.session[BitmapBitWidth-1:0];

  always_comb begin
    cur_stab = read_fresh_q ? stab_rdata : held_stab_q;
    cur_next = read_fresh_q ? snext_rdata : held_next_q;
    cur_prev = read_fresh_q ? sprev_rdata : held_prev_q;
    cur_lane = held_lane_q;
    if (read_fresh_q) begin
      cur_lane.open_flags  = open_written_q[read_lane_addr] ? lane_rdata.open_flags : '0;
      cur_lane.order_flags = summary_q[read_lane_addr] ? lane_rdata.order_flags : '0;
    end
    if (write_valid_q) begin
      if (write_q.stab_addr == read_req_q.session) begin
        cur_stab = write_q.stab_data;
      end
      if (write_q.snext_we && (write_q.snext_addr == read_req_q.handle)) begin
        cur_next = write_q.snext_data;
      end
      if (write_q.sprev_we && (write_q.sprev_addr == read_req_q.handle)) begin
        cur_prev = write_q.sprev_data;
      end
      if (write_q.lane_we && (write_q.lane_addr == read_lane_addr)) begin
        cur_lane = write_q.lane_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      held_stab_q <= cur_stab;
      held_next_q <= cur_next;
      held_prev_q <= cur_prev;
      held_lane_q <= cur_lane;
    end
  end

  // request execution
  always_comb begin
    handle_ptr_t self_ptr;
    handle_ptr_t prev_ptr;
    handle_ptr_t next_ptr;
    self_ptr             = '{valid: 1'b1, handle: read_req_q.handle};
    prev_ptr             = cur_prev.ptr;
    next_ptr             = cur_next.ptr;

    read_write           = '0;
    read_write.stab_addr = read_req_q.session;
    read_write.stab_data = cur_stab;
    read_write.lane_addr = read_lane_addr;
    read_write.lane_data = cur_lane;

    unique case (read_req_q.op)
      SESS_LINK: begin
        read_write.sprev_we   = 1'b1;
        read_write.sprev_addr = read_req_q.handle;
        if (cur_stab.fields.count == '0) begin
          read_write.stab_data.fields.head = self_ptr;
          read_write.lane_we = 1'b1;
          read_write.lane_data.order_flags = cur_lane.order_flags | lane_flag_of(read_flag_index);
        end else begin
          read_write.snext_we = 1'b1;
          read_write.snext_addr = cur_stab.fields.tail.handle;
          read_write.snext_data = '{
              ptr: self_ptr,
              instrument: cur_stab.tail_instrument,
              side: cur_stab.tail_side
          };
          read_write.sprev_data = '{
              ptr: cur_stab.fields.tail,
              instrument: cur_stab.tail_instrument,
              side: cur_stab.tail_side
          };
        end
        read_write.stab_data.fields.tail = self_ptr;
        read_write.stab_data.fields.count = cur_stab.fields.count + 1'b1;
        read_write.stab_data.tail_instrument = read_req_q.instrument;
        read_write.stab_data.tail_side = read_req_q.side;
      end

      // the prev word carries the prev order's scope, so both neighbours can be
      // rewritten whole
      SESS_UNLINK: begin
        if (prev_ptr.valid) begin
          read_write.snext_we = 1'b1;
          read_write.snext_addr = prev_ptr.handle;
          read_write.snext_data = '{
              ptr: next_ptr,
              instrument: cur_prev.instrument,
              side: cur_prev.side
          };
        end else begin
          read_write.stab_data.fields.head = next_ptr;
        end
        if (next_ptr.valid) begin
          read_write.sprev_we   = 1'b1;
          read_write.sprev_addr = next_ptr.handle;
          read_write.sprev_data = cur_prev;
        end else begin
          read_write.stab_data.fields.tail = prev_ptr;
          read_write.stab_data.tail_instrument = cur_prev.instrument;
          read_write.stab_data.tail_side = cur_prev.side;
        end
        read_write.stab_data.fields.count = cur_stab.fields.count - 1'b1;
        if (cur_stab.fields.count == count_t'(1)) begin
          read_write.lane_we = 1'b1;
          read_write.lane_data.order_flags = cur_lane.order_flags & ~lane_flag_of(read_flag_index);
        end
      end

      default: begin
        read_write.lane_we = 1'b1;
        if (read_req_q.op == SESS_OPEN) begin
          read_write.lane_data.open_flags = cur_lane.open_flags | lane_flag_of(read_flag_index);
        end else begin
          read_write.lane_data.open_flags = cur_lane.open_flags & ~lane_flag_of(read_flag_index);
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // LANE WORD FLAGS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_q      <= '0;
      open_written_q <= '0;
    end else if (write_go && write_q.lane_we) begin
      summary_q[write_q.lane_addr]      <= |write_q.lane_data.order_flags;
      open_written_q[write_q.lane_addr] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // LANE WORD READS
  // ---------------------------------------------------------------------------
  // The data is valid in the cycle after the read only, because the unit's
  // own reads reuse the RAM output. The lane's summary row is taken with the
  // read, so row and word both show every write made before the read cycle.
  lane_t                           lane_rd_lane;
  logic  [SessionWordsPerLane-1:0] lane_rd_summary_q;
  logic                            lane_rd_live_q;

  assign lane_rd_lane = lane_rd_addr[$bits(lane_word_addr_t)-1-:LaneWidth];

  always_ff @(posedge clk) begin
    if (lane_rd_en) begin
      lane_rd_summary_q <= summary_q[{lane_rd_lane, SessionWordWidth'(0)}+:SessionWordsPerLane];
      lane_rd_live_q    <= summary_q[lane_rd_addr];
    end
  end

  assign lane_rd_data.word_summary = lane_rd_summary_q;
  assign lane_rd_data.order_flags  = lane_rd_live_q ? lane_rdata.order_flags : '0;

  // ---------------------------------------------------------------------------
  // OPEN FLAG READS
  // ---------------------------------------------------------------------------
  // A copy of the open flags with a read port of its own, so flag reads never
  // wait. It is written with the lane word and reads as zero until then.
  lane_flags_t                      open_flags_data;
  logic                             open_written_rd_q;
  logic        [BitmapBitWidth-1:0] open_bit_q;

  amp_ram_1r1w #(
      .Depth(BitmapDepth),
      .Width(SessionWordBits)
  ) u_open_ram (
      .clk(clk),
      .rd_en(open_rd_en),
      .rd_addr(lane_addr_of(open_rd_session)),
      .rd_data(open_flags_data),
      .wr_en(write_go && write_q.lane_we),
      .wr_addr(write_q.lane_addr),
      .wr_data(write_q.lane_data.open_flags)
  );

  always_ff @(posedge clk) begin
    if (open_rd_en) begin
      open_written_rd_q <= open_written_q[lane_addr_of(open_rd_session)];
      open_bit_q        <= open_rd_session[BitmapBitWidth-1:0];
    end
  end

  assign open_rd_data = open_written_rd_q && open_flags_data[open_bit_q];

endmodule
