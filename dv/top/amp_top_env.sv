// Testbench environment of amp_top: gateways, consumers, register master and the tests.
`timescale 1ns / 1ps

package amp_top_env_pkg;
  import amp_pkg::*;
  import amp_ref_model_pkg::*;
  import amp_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  `include "amp_tb_regs.svh"

  localparam int AutoHeartbeat = -1;  // frame tag of the gateways' own heartbeats
  localparam int BucketGuardNs = 200;  // distance of an admin push from a bucket boundary
  localparam int PointSettleCycles = 80;

  class amp_top_env;
    virtual amp_top_if vif;
    amp_ref_model model;
    longint unsigned seed;
    string test_name;
    int errors;
    string first_error;
    longint unsigned watchdog_cycles;
    bit any_event_seq;
    longint unsigned event_seq_map[longint unsigned];
    longint unsigned last_mapped_seen[2];  // reports, market data

    // settings mirrored from the registers
    int hold_ns;
    longint unsigned skew_ns;

    // gateway knobs
    bit gw_hold;  // no frame starts
    bit traffic_paused[NumLanes];  // random traffic leaves the lane alone
    bit heartbeat_enable[NumLanes];
    int heartbeat_interval;
    int beat_gap_percent[NumLanes];
    amp_frame gw_queue[NumLanes][$];
    amp_frame gw_current[NumLanes];
    longint unsigned gw_frames_done[NumLanes];
    longint unsigned gw_beats_done[NumLanes];
    longint unsigned gw_first_transfer_cycle[NumLanes];

    // consumer knobs: 0 always ready, 1 ready a share of cycles, 2 long stalls, 3 stalled
    int rpt_bp_mode;
    int rpt_bp_percent;
    int md_bp_mode;
    int md_bp_percent;
    int stall_max;

    // what the consumers saw
    longint unsigned lane_rejects_seen;
    longint unsigned engine_reports_seen;
    longint unsigned md_seen;
    longint unsigned events_seen;
    longint unsigned last_event_seq;
    longint unsigned last_event_ts;
    longint unsigned first_event_cycle;
    longint unsigned last_event_cycle;
    bit record_reports;
    int report_kinds[int];  // engine reports seen, by type and reason
    rpt_rec_t recorded[$];
    longint unsigned report_cycles[$];  // first-beat cycle of each engine report while recording
    longint unsigned init_done_cycle;
    longint unsigned axil_aw_cycle;  // first address handshakes after reset
    longint unsigned axil_ar_cycle;

    // releasable point as the time keeper sees it
    longint unsigned point_bucket;
    longint unsigned point_moved_cycle;
    longint unsigned point_value;
    longint unsigned point_value_cycle;

    // -------------------------------------------------------------------------
    // ERRORS AND END OF TEST
    // -------------------------------------------------------------------------
    function void tb_error(string text);
      errors++;
      if (errors == 1) first_error = text;
      $display("ERROR [cycle %0d]: %s", vif.cycle, text);
      if (errors >= 20) begin
        $display("TEST FAILED: %s (and %0d more)", first_error, errors - 1);
        $fatal(1, "too many errors");
      end
    endfunction

    function void finish_test();
      check_drained("end of test");
      if (errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED: %s", first_error);
        $fatal(1, "%0d errors", errors);
      end
    endfunction

    function void check_drained(string label);
      if (model.exp_rpt.size() != 0)
        tb_error($sformatf(
                 "%s: %0d engine reports not seen, first %s",
                 label,
                 model.exp_rpt.size(),
                 rpt_string(
                     model.exp_rpt[0]
                 )
                 ));
      if (model.exp_md.size() != 0)
        tb_error($sformatf(
                 "%s: %0d market-data messages not seen, first %s",
                 label,
                 model.exp_md.size(),
                 md_string(
                     model.exp_md[0]
                 )
                 ));
      for (int l = 0; l < NumLanes; l++)
      if (model.exp_lane_rej[l].size() != 0)
        tb_error($sformatf(
                 "%s: %0d lane rejects of lane %0d not seen", label, model.exp_lane_rej[l].size(), l
                 ));
      if (!model.all_released())
        tb_error($sformatf(
                 "%s: %0d messages never released by the model", label, model.pending_messages()));
      if (model.wheel.size() != 0)
        tb_error($sformatf("%s: %0d deferred cancels still wait", label, model.wheel.size()));
    endfunction


    // -------------------------------------------------------------------------
    // GATEWAY BUS MODELS
    // -------------------------------------------------------------------------
    task gateway(int lane);
      amp_rng rng = new(seed * 1009 + lane);
      amp_frame frame;
      beat_t sent[$];
      int beat = 0;
      int idle = 0;
      int gap = -1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          gw_current[lane] = null;
          sent.delete();
          beat = 0;
          idle = 0;
          gap  = -1;
          vif.s_tvalid[lane] <= 1'b0;
          vif.s_tlast[lane]  <= 1'b0;
          continue;
        end

        // beat taken
        if (vif.s_tvalid[lane] && vif.s_tready[lane]) begin
          if (!vif.init_done) tb_error($sformatf("lane %0d transfer while init_done is low", lane));
          if (gw_first_transfer_cycle[lane] == 0) gw_first_transfer_cycle[lane] = vif.cycle;
          sent.push_back(vif.s_tdata[lane]);
          gw_beats_done[lane]++;
          beat++;
          if (vif.s_tlast[lane]) begin
            frame = gw_current[lane];
            frame.result = model.lane_frame(lane, sent, vif.tod);
            frame.done_cycle = vif.cycle;
            frame.done_tod = vif.tod;
            frame.done = 1;
            gw_frames_done[lane]++;
            gw_current[lane] = null;
            sent.delete();
            beat = 0;
            idle = 0;
          end
        end
        if (vif.s_tvalid[lane] && !vif.s_tready[lane]) continue;

        // next frame, a heartbeat, or nothing
        if (gw_current[lane] == null) begin
          if (gw_hold) begin
            vif.s_tvalid[lane] <= 1'b0;
            continue;
          end
          if (gw_queue[lane].size() != 0) begin
            if (gap < 0) gap = gw_queue[lane][0].gap_before;
            if (gap > 0) begin
              gap--;
              vif.s_tvalid[lane] <= 1'b0;
              continue;
            end
            gap = -1;
            gw_current[lane] = gw_queue[lane].pop_front();
          end else if (heartbeat_enable[lane] && ++idle >= heartbeat_interval) begin
            gw_current[lane] = amp_frame::heartbeat();
            gw_current[lane].tag = AutoHeartbeat;
          end else begin
            vif.s_tvalid[lane] <= 1'b0;
            continue;
          end
          gw_current[lane].build(vif.tod, model.lane_last_ts[lane], skew_ns, rng);
          beat = 0;
        end

        // drive a beat, sometimes with a bubble inside the frame
        frame = gw_current[lane];
        if (beat != 0 && rng.chance(beat_gap_percent[lane])) begin
          vif.s_tvalid[lane] <= 1'b0;
        end else begin
          vif.s_tvalid[lane] <= 1'b1;
          vif.s_tdata[lane]  <= frame.beats[beat];
          vif.s_tlast[lane]  <= (beat == frame.beats.size() - 1);
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // CONSUMERS
    // -------------------------------------------------------------------------
    function bit ready_draw(amp_rng rng, int mode, int percent, ref int stall);
      case (mode)
        1: return rng.chance(percent);
        2: begin
          if (stall > 0) begin
            stall--;
            return 0;
          end
          if (rng.chance(100 - percent)) stall = rng.range(1, stall_max);
          return stall == 0;
        end
        3: return 0;
        default: return 1;
      endcase
    endfunction

    // With +any_event_seq, event numbers are held only to rising in event order, and each seen
    // number is mapped to the model's, so that other differences still show.
    function longint unsigned mapped_event_seq(int stream, longint unsigned expected,
                                               longint unsigned seen);
      if (!any_event_seq) return seen;
      if (event_seq_map.exists(expected))
        return (event_seq_map[expected] == seen) ? expected : seen;
      if (seen <= last_mapped_seen[stream]) return seen;
      event_seq_map[expected]  = seen;
      last_mapped_seen[stream] = seen;
      return expected;
    endfunction

    function void check_report(byte unsigned data[], longint unsigned first_cycle);
      rpt_rec_t seen = rpt_decode(data);
      rpt_rec_t raw = seen;
      rpt_rec_t expected;
      string diff;

      if (seen.rtype == RPT_LANE_REJECT) begin
        lane_rejects_seen++;
        if (seen.stream_seq != lane_rejects_seen)
          tb_error($sformatf(
                   "lane reject number %0d, expected %0d", seen.stream_seq, lane_rejects_seen));
        if (seen.lane >= NumLanes || model.exp_lane_rej[seen.lane].size() == 0) begin
          tb_error($sformatf("unexpected lane reject %s", rpt_string(seen)));
          return;
        end
        expected = model.exp_lane_rej[seen.lane].pop_front();
        diff = rpt_diff(expected, seen, 0, 0);
        if (diff != "")
          tb_error($sformatf(
                   "lane reject mismatch:%s\n  expected %s\n  seen     %s",
                   diff,
                   rpt_string(
                       expected
                   ),
                   rpt_string(
                       seen
                   )
                   ));
        return;
      end

      engine_reports_seen++;
      if (!report_kinds.exists(seen.rtype * 256 + seen.reason))
        report_kinds[seen.rtype*256+seen.reason] = 0;
      report_kinds[seen.rtype*256+seen.reason]++;
      if (model.exp_rpt.size() == 0) begin
        tb_error($sformatf("unexpected engine report %s", rpt_string(seen)));
        return;
      end
      expected = model.exp_rpt.pop_front();
      seen.event_seq = mapped_event_seq(0, expected.event_seq, seen.event_seq);
      diff = rpt_diff(expected, seen, 1, vif.tod);
      if (diff != "")
        tb_error($sformatf(
                 "engine report mismatch:%s\n  expected %s\n  seen     %s",
                 diff,
                 rpt_string(
                     expected
                 ),
                 rpt_string(
                     seen
                 )
                 ));
      if (seen.ts < last_event_ts)
        tb_error($sformatf("event time went back from %0d to %0d", last_event_ts, seen.ts));
      last_event_ts = seen.ts;
      if (seen.event_seq != last_event_seq) begin
        events_seen++;
        last_event_seq = seen.event_seq;
        if (first_event_cycle == 0) first_event_cycle = first_cycle;
        last_event_cycle = first_cycle;
      end
      if (record_reports) begin
        recorded.push_back(raw);
        report_cycles.push_back(first_cycle);
      end
    endfunction

    function void check_md(byte unsigned data[]);
      md_rec_t seen = md_decode(data);
      md_rec_t expected;
      string   diff;
      md_seen++;
      if (model.exp_md.size() == 0) begin
        tb_error($sformatf("unexpected market data %s", md_string(seen)));
        return;
      end
      expected = model.exp_md.pop_front();
      seen.event_seq = mapped_event_seq(1, expected.event_seq, seen.event_seq);
      diff = md_diff(expected, seen);
      if (diff != "")
        tb_error($sformatf(
                 "market data mismatch:%s\n  expected %s\n  seen     %s",
                 diff,
                 md_string(
                     expected
                 ),
                 md_string(
                     seen
                 )
                 ));
    endfunction

    task report_consumer();
      amp_rng rng = new(seed * 7919 + 1);
      byte unsigned data[];
      int beat = 0;
      int stall = 0;
      bit held = 0;
      logic [ReportDataWidth-1:0] held_data;
      logic held_last;
      longint unsigned first_cycle;
      data = new[ReportBytes];
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          beat = 0;
          held = 0;
          vif.rpt_tready <= 1'b0;
          continue;
        end
        if (vif.rpt_tvalid && !vif.init_done) tb_error("report valid while init_done is low");
        if (held && (!vif.rpt_tvalid || vif.rpt_tdata != held_data || vif.rpt_tlast != held_last))
          tb_error("report stream changed while stalled");
        if (vif.rpt_tvalid && vif.rpt_tready) begin
          for (int j = 0; j < ReportDataWidth / 8; j++)
          data[beat*(ReportDataWidth/8)+j] = vif.rpt_tdata[8*j+:8];
          if (beat == 0) first_cycle = vif.cycle;
          if (vif.rpt_tlast != (beat == ReportBeats - 1)) tb_error("report tlast misplaced");
          if (beat == ReportBeats - 1) begin
            beat = 0;
            check_report(data, first_cycle);
          end else beat++;
        end
        held = vif.rpt_tvalid && !vif.rpt_tready;
        held_data = vif.rpt_tdata;
        held_last = vif.rpt_tlast;
        vif.rpt_tready <= ready_draw(rng, rpt_bp_mode, rpt_bp_percent, stall);
      end
    endtask

    task md_consumer();
      amp_rng rng = new(seed * 104729 + 2);
      byte unsigned data[];
      int beat = 0;
      int stall = 0;
      bit held = 0;
      logic [MdDataWidth-1:0] held_data;
      logic held_last;
      data = new[MdBytes];
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          beat = 0;
          held = 0;
          vif.md_tready <= 1'b0;
          continue;
        end
        if (vif.md_tvalid && !vif.init_done) tb_error("market-data valid while init_done is low");
        if (held && (!vif.md_tvalid || vif.md_tdata != held_data || vif.md_tlast != held_last))
          tb_error("market-data stream changed while stalled");
        if (vif.md_tvalid && vif.md_tready) begin
          for (int j = 0; j < MdDataWidth / 8; j++)
          data[beat*(MdDataWidth/8)+j] = vif.md_tdata[8*j+:8];
          if (vif.md_tlast != (beat == MdBeats - 1)) tb_error("market-data tlast misplaced");
          if (beat == MdBeats - 1) begin
            beat = 0;
            check_md(data);
          end else beat++;
        end
        held = vif.md_tvalid && !vif.md_tready;
        held_data = vif.md_tdata;
        held_last = vif.md_tlast;
        vif.md_tready <= ready_draw(rng, md_bp_mode, md_bp_percent, stall);
      end
    endtask


    // -------------------------------------------------------------------------
    // TIME EVENTS
    // -------------------------------------------------------------------------
    function longint unsigned releasable_point();
      return model.releasable_point(time_test_point(vif.tod, hold_ns));
    endfunction

    // Time events cannot be seen at the ports, so the model takes one as soon as the point it
    // sees enters a later bucket. The model's watermarks move no later than the sequencer's,
    // so its time event never comes after the design's.
    task time_keeper();
      forever begin
        longint unsigned point;
        @(posedge vif.clk);
        if (!vif.rst_n || !vif.init_done) continue;
        point = releasable_point();
        if ((point >> model.bucket_shift) != point_bucket) begin
          point_bucket = point >> model.bucket_shift;
          point_moved_cycle = vif.cycle;
        end
        if (point != point_value) begin
          point_value = point;
          point_value_cycle = vif.cycle;
        end
        void'(model.time_point(point));
      end
    endtask

    // While cancels wait in the wheel, an admin command that meets a time event could take
    // either place in the design. The push therefore waits until the point has stayed in its
    // bucket for a while and is not near the next boundary. With the gateways held, a point
    // that only the watermarks hold below the time bus can no longer move, so it may also
    // settle near a boundary.
    task settle_time();
      longint unsigned size;
      int count = 0;
      if (model.wheel.size() == 0) return;
      size = longint'(1) << model.bucket_shift;
      if (size <= 2 * BucketGuardNs)
        tb_error($sformatf("buckets of %0d ns are too short to place an admin command", size));
      while ((vif.cycle < point_moved_cycle + PointSettleCycles ||
              releasable_point() % size + BucketGuardNs >= size) && !point_held()) begin
        @(posedge vif.clk);
        if (++count > 100_000) begin
          tb_error("the releasable point never settled");
          return;
        end
      end
    endtask

    function bit point_held();
      return gw_hold && lanes_quiet_frames() && vif.cycle >= point_value_cycle + PointSettleCycles &&
          release_time(point_value, hold_ns + BucketGuardNs) < vif.tod;
    endfunction

    // Drain the wheel by time events alone, then everything else.
    task drain_wheel(int limit = 2_000_000);
      int count = 0;
      wait_released();
      while (model.wheel.size() != 0) begin
        @(posedge vif.clk);
        if (++count > limit) begin
          tb_error($sformatf("%0d deferred cancels never fell due", model.wheel.size()));
          break;
        end
      end
      drain();
    endtask

    // -------------------------------------------------------------------------
    // REGISTER MASTER
    // -------------------------------------------------------------------------
    task axil_write(input logic [AxilAddrWidth-1:0] addr, input logic [AxilDataWidth-1:0] data,
                    output logic [1:0] resp);
      bit address_done = 0;
      bit data_done = 0;
      resp = 2'b11;
      vif.s_axil_awaddr  <= addr;
      vif.s_axil_awvalid <= 1'b1;
      vif.s_axil_wdata   <= data;
      vif.s_axil_wstrb   <= '1;
      vif.s_axil_wvalid  <= 1'b1;
      vif.s_axil_bready  <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) return;
        if (vif.s_axil_bvalid && !(address_done && data_done))
          tb_error("write response before address and data");
        if (vif.s_axil_awvalid && vif.s_axil_awready) begin
          if (axil_aw_cycle == 0) axil_aw_cycle = vif.cycle;
          address_done = 1;
          vif.s_axil_awvalid <= 1'b0;
        end
        if (vif.s_axil_wvalid && vif.s_axil_wready) begin
          data_done = 1;
          vif.s_axil_wvalid <= 1'b0;
        end
        if (vif.s_axil_bvalid && vif.s_axil_bready && address_done && data_done) begin
          resp = vif.s_axil_bresp;
          vif.s_axil_bready <= 1'b0;
          return;
        end
      end
    endtask

    task axil_read(input logic [AxilAddrWidth-1:0] addr, output logic [AxilDataWidth-1:0] data,
                   output logic [1:0] resp);
      bit address_done = 0;
      resp = 2'b11;
      data = '0;
      vif.s_axil_araddr  <= addr;
      vif.s_axil_arvalid <= 1'b1;
      vif.s_axil_rready  <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) return;
        if (vif.s_axil_rvalid && !address_done) tb_error("read data before the address");
        if (vif.s_axil_arvalid && vif.s_axil_arready) begin
          if (axil_ar_cycle == 0) axil_ar_cycle = vif.cycle;
          address_done = 1;
          vif.s_axil_arvalid <= 1'b0;
        end
        if (vif.s_axil_rvalid && vif.s_axil_rready && address_done) begin
          data = vif.s_axil_rdata;
          resp = vif.s_axil_rresp;
          vif.s_axil_rready <= 1'b0;
          return;
        end
      end
    endtask

    task reg_write(input logic [AxilAddrWidth-1:0] addr, input logic [31:0] data);
      logic [1:0] resp;
      axil_write(addr, data, resp);
      if (resp != 2'b00)
        tb_error($sformatf("register write %04h <= %08h answered %0d", addr, data, resp));
    endtask

    task reg_read(input logic [AxilAddrWidth-1:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      axil_read(addr, data, resp);
      if (resp != 2'b00) tb_error($sformatf("register read %04h answered %0d", addr, resp));
    endtask

    // -------------------------------------------------------------------------
    // RESET
    // -------------------------------------------------------------------------
    function void models_reset();
      model.reset();
      for (int l = 0; l < NumLanes; l++) gw_queue[l].delete();
      lane_rejects_seen = 0;
      event_seq_map.delete();
      last_mapped_seen = '{0, 0};
      engine_reports_seen = 0;
      report_kinds.delete();
      md_seen = 0;
      events_seen = 0;
      last_event_seq = 0;
      last_event_ts = 0;
      first_event_cycle = 0;
      last_event_cycle = 0;
      init_done_cycle = 0;
      axil_aw_cycle = 0;
      axil_ar_cycle = 0;
      for (int l = 0; l < NumLanes; l++) gw_first_transfer_cycle[l] = 0;
      hold_ns = HoldWindowMin;
      skew_ns = SkewBoundReset;
      model.set_skew_bound(SkewBoundReset);
    endfunction

    // Reset asserted at an odd moment within the cycle, released on a clean edge.
    task apply_reset(int cycles);
      #0.4;
      vif.rst_n = 1'b0;
      vif.s_axil_awvalid <= 1'b0;
      vif.s_axil_wvalid  <= 1'b0;
      vif.s_axil_arvalid <= 1'b0;
      vif.s_axil_bready  <= 1'b0;
      vif.s_axil_rready  <= 1'b0;
      models_reset();
      repeat (cycles) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    task wait_init();
      int count = 0;
      while (!vif.init_done) begin
        @(posedge vif.clk);
        if (++count > 200_000) begin
          tb_error("init_done never rose");
          return;
        end
      end
    endtask

    task reset_and_init();
      apply_reset(8);
      wait_init();
      @(posedge vif.clk);
    endtask

    // -------------------------------------------------------------------------
    // STIMULUS AND SYNCHRONIZATION
    // -------------------------------------------------------------------------
    function amp_frame send(int lane, msg_fields_t fields);
      amp_frame frame = new(fields);
      gw_queue[lane].push_back(frame);
      return frame;
    endfunction

    function amp_frame send_at(int lane, msg_fields_t fields, longint unsigned ts);
      amp_frame frame = new(fields);
      frame.stamp = STAMP_EXPLICIT;
      frame.explicit_ts = ts;
      gw_queue[lane].push_back(frame);
      return frame;
    endfunction

    task wait_frame(amp_frame frame);
      while (!frame.done) @(posedge vif.clk);
    endtask

    // a time after every lane's last timestamp and tod, for frames with explicit times
    function longint unsigned fresh_time(int margin);
      longint unsigned latest = vif.tod;
      for (int l = 0; l < NumLanes; l++)
      if (model.lane_last_ts[l] > latest) latest = model.lane_last_ts[l];
      return latest + margin;
    endfunction

    function bit lanes_idle();
      for (int l = 0; l < NumLanes; l++) begin
        if (gw_queue[l].size() != 0) return 0;
        if (gw_current[l] != null && gw_current[l].tag != AutoHeartbeat) return 0;
      end
      return 1;
    endfunction

    // nothing on any lane, heartbeats included
    function bit lanes_quiet();
      for (int l = 0; l < NumLanes; l++)
      if (gw_queue[l].size() != 0 || gw_current[l] != null) return 0;
      return 1;
    endfunction

    task wait_lanes_idle();
      while (!lanes_idle()) @(posedge vif.clk);
    endtask

    // Everything sent so far has left the sequencer: the model released it, and the hold
    // window and the specification's release bound have passed since.
    task wait_released();
      wait_lanes_idle();
      while (!model.all_released()) @(posedge vif.clk);
      while (vif.tod < release_time(model.last_released_ts, hold_ns)) @(posedge vif.clk);
      repeat (32) @(posedge vif.clk);
    endtask

    function bit expectations_empty();
      if (model.exp_rpt.size() != 0 || model.exp_md.size() != 0) return 0;
      for (int l = 0; l < NumLanes; l++) if (model.exp_lane_rej[l].size() != 0) return 0;
      return 1;
    endfunction

    task drain(int limit = 100_000);
      int count = 0;
      wait_released();
      while (!expectations_empty()) begin
        @(posedge vif.clk);
        if (++count > limit) begin
          check_drained("drain timeout");
          return;
        end
      end
      repeat (16) @(posedge vif.clk);
    endtask

    // -------------------------------------------------------------------------
    // CONFIGURATION HELPERS
    // -------------------------------------------------------------------------
    task configure_sequencer(int hold, longint unsigned skew, longint unsigned timeout);
      reg_write(RegHoldWindow, hold);
      reg_write(RegSkewBound, skew);
      reg_write(RegLaneTimeout, timeout);
      hold_ns = hold;
      skew_ns = skew;
      model.set_skew_bound(skew);
    endtask

    task lane_session(int lane, int session, bit enable, int account);
      reg_write(RegSessionLane, lane);
      reg_write(RegSessionIndex, session);
      reg_write(RegSessionData, session_data(enable, account));
      reg_write(RegSessionDoorbell, 1);
      model.write_lane_session(lane, session, enable, account);
    endtask

    task shadow_write(int instrument, instr_cfg_t cfg);
      reg_write(RegInstrSelect, instrument);
      reg_write(shadow_register(0), cfg.tick);
      reg_write(shadow_register(1), cfg.lot);
      reg_write(shadow_register(2), cfg.band_low);
      reg_write(shadow_register(3), cfg.band_high);
      reg_write(shadow_register(4), cfg.max_qty);
      reg_write(shadow_register(5), cfg.ref_price);
      reg_write(shadow_register(6), cfg.dwell);
      reg_write(shadow_register(7), shadow_modes(cfg));
      model.write_shadow(instrument, cfg);
    endtask

    int admin_tag;
    longint unsigned admin_fills;  // of the last command pushed in traffic

    function admin_cmd_t admin_cmd(admin_op_e op, int instrument, int state, int lane, int session,
                                   int shift, bit cancel = 0, bit purge = 0);
      admin_cmd_t cmd = '0;
      cmd.op = op;
      cmd.tag = 16'(++admin_tag);
      cmd.instrument = 8'(instrument);
      cmd.state = trading_state_e'(state);
      cmd.lane = 3'(lane);
      cmd.session = session_t'(session);
      cmd.shift = bucket_shift_t'(shift);
      cmd.cancel = cancel;
      cmd.purge = purge;
      return cmd;
    endfunction

    // The model takes the command when it is pushed, so the push waits for everything sent
    // before it to be released.
    task push_admin(admin_cmd_t cmd);
      reg_write(RegAdminCommand, admin_command_word(cmd));
      reg_write(RegAdminTarget, admin_target_word(cmd));
      reg_write(RegAdminArgument, admin_argument_word(cmd));
      settle_time();
      model.admin(cmd);
      reg_write(RegAdminDoorbell, 1);
    endtask

    task admin(admin_op_e op, int instrument, int state = 0, int lane = 0, int session = 0,
               int shift = 0, bit cancel = 0, bit purge = 0);
      wait_released();
      push_admin(admin_cmd(op, instrument, state, lane, session, shift, cancel, purge));
      drain();
    endtask

    // An admin command while traffic flows. No frame starts around the push, which waits
    // until every report the model expects has come out, so the design has released every
    // message the model has. A message that the model still holds waits for a watermark in
    // the design too, so both place the command between the same two messages.
    task admin_in_traffic(admin_cmd_t cmd);
      reg_write(RegAdminCommand, admin_command_word(cmd));
      reg_write(RegAdminTarget, admin_target_word(cmd));
      reg_write(RegAdminArgument, admin_argument_word(cmd));
      gw_hold = 1;
      while (!lanes_quiet_frames() || model.exp_rpt.size() != 0) @(posedge vif.clk);
      settle_time();
      admin_fills = model.fills_done;
      model.admin(cmd);
      admin_fills = model.fills_done - admin_fills;
      reg_write(RegAdminDoorbell, 1);
      gw_hold = 0;
    endtask

    // no frame on any lane's bus
    function bit lanes_quiet_frames();
      for (int l = 0; l < NumLanes; l++) if (gw_current[l] != null) return 0;
      return 1;
    endfunction

    // Stop a lane's heartbeats and wait until it is declared dead. Both egress streams are
    // held meanwhile, because its lane-down event leaves the design before the model can
    // hear of it.
    task kill_lane(int lane, bit cancel);
      logic [31:0] status;
      int saved_rpt = rpt_bp_mode;
      int saved_md = md_bp_mode;
      int count = 0;
      heartbeat_enable[lane] = 0;
      rpt_bp_mode = 3;
      md_bp_mode = 3;
      do begin
        reg_read(RegLaneHealthBase + AxilAddrWidth'(16 * lane), status);
        if (++count > 10_000) begin
          tb_error($sformatf("lane %0d never timed out", lane));
          break;
        end
      end while (status[0]);
      model.lane_dead(lane, cancel);
      rpt_bp_mode = saved_rpt;
      md_bp_mode  = saved_md;
    endtask

    // tick 5, lot 10, band 100 to 200 (21 levels), largest quantity 1,000
    function instr_cfg_t default_config();
      return instrument_config(5, 10, 100, 200, 1000, 0, MRT_OFF);
    endfunction

    task open_instrument(int instrument, instr_cfg_t cfg);
      shadow_write(instrument, cfg);
      admin(ADM_COMMIT, instrument);
      admin(ADM_STATE, instrument, TS_CONTINUOUS);
    endtask

    task open_session(int lane, int session, int account);
      lane_session(lane, session, 1, account);
      admin(ADM_SESSION_UP, 0, 0, lane, session);
    endtask

    // reset, sequencer settings and heartbeats on every lane
    task start_run(int hold = HoldWindowMin, longint unsigned skew = 2000);
      reset_and_init();
      foreach (heartbeat_enable[l]) heartbeat_enable[l] = 1;
      configure_sequencer(hold, skew, 32'hFFFF_FFFF);
    endtask

    function msg_fields_t new_order(int order_type, int side, int instrument, int session,
                                    longint unsigned coid, int price, int unsigned qty);
      return msg_fields(MSG_NEW, order_type, side, instrument, session, 0, coid, price, qty);
    endfunction

    function msg_fields_t cancel_order(int side, int instrument, int session,
                                       longint unsigned coid);
      return msg_fields(MSG_CANCEL, 0, side, instrument, session, 0, coid, 0, 0);
    endfunction

    function msg_fields_t replace_order(int side, int instrument, int session,
                                        longint unsigned coid, int price, int unsigned qty);
      return msg_fields(MSG_REPLACE, 0, side, instrument, session, 0, coid, price, qty);
    endfunction

    // one message, waited for until it has left the lane
    task post(int lane, msg_fields_t fields);
      amp_frame frame = send(lane, fields);
      wait_frame(frame);
    endtask

    // Status registers and counters against the model, with the lanes quiet.
    task check_registers(string label);
      logic [31:0] value;
      logic [31:0] high;
      bit heartbeats[NumLanes];
      logic [7:0] cam = '0;
      foreach (heartbeat_enable[l]) begin
        heartbeats[l] = heartbeat_enable[l];
        heartbeat_enable[l] = 0;
      end
      while (!lanes_quiet()) @(posedge vif.clk);
      repeat (8) @(posedge vif.clk);

      reg_read(RegStatus, value);
      for (int l = 0; l < NumLanes; l++) cam[l] = model.cam_used[l];
      if (value[0] != 1 || value[12:8] != 5'(model.bucket_shift) || value[23:16] != cam)
        tb_error($sformatf(
                 "%s: STATUS %08h, expected shift %0d and overflow entries %02h",
                 label,
                 value,
                 model.bucket_shift,
                 cam
                 ));
      reg_read(RegLiveOrders, value);
      if (value[15:0] != 16'(model.resting_count()))
        tb_error($sformatf(
                 "%s: LIVE_ORDERS %0d, expected %0d", label, value[15:0], model.resting_count()));
      reg_read(RegFillCountLow, value);
      reg_read(RegFillCountHigh, high);
      if ({high, value} != model.fills_done)
        tb_error($sformatf(
                 "%s: FILL_COUNT %0d, expected %0d", label, {high, value}, model.fills_done));
      for (int reason = 0; reason < NumReasonCounters; reason++) begin
        longint unsigned expected = model.reject_count.exists(
            reason
        ) ? model.reject_count[reason] : 0;
        reg_read(RegRejectCountBase + AxilAddrWidth'(4 * reason), value);
        if (value != 32'(expected))
          tb_error($sformatf(
                   "%s: REJECT_COUNT[%0d] %0d, expected %0d", label, reason, value, expected));
      end
      for (int l = 0; l < NumLanes; l++) begin
        reg_read(RegLaneHealthBase + AxilAddrWidth'(16 * l), value);
        if (value[0] != 1'b1) tb_error($sformatf("%s: lane %0d not live", label, l));
        reg_read(RegLaneHealthBase + AxilAddrWidth'(16 * l + 12), value);
        if (value != 32'(model.lane_accepts[l]))
          tb_error($sformatf(
                   "%s: ACCEPT_COUNT[%0d] %0d, expected %0d", label, l, value, model.lane_accepts[l]
                   ));
      end
      reg_read(RegCommitStatus, value);
      if (value[15:0] != {8'(model.last_commit_instrument), 8'(model.last_commit_status)})
        tb_error($sformatf(
                 "%s: COMMIT_STATUS %08h, expected status %0d of instrument %0d",
                 label,
                 value,
                 model.last_commit_status,
                 model.last_commit_instrument
                 ));
      for (int i = 0; i < 4 && i < NumInstruments; i++) begin
        reg_write(RegInstrSelect, i);
        reg_read(RegShadowState, value);
        if (value[1:0] != 2'(model.live[i].state))
          tb_error($sformatf(
                   "%s: STATE of instrument %0d reads %0d, expected %0d",
                   label,
                   i,
                   value[1:0],
                   model.live[i].state
                   ));
      end
      foreach (heartbeat_enable[l]) heartbeat_enable[l] = heartbeats[l];
    endtask

    function void expect_reason(int reason, string label);
      if (!model.reason_count.exists(reason))
        tb_error($sformatf("%s: reason %0d never produced", label, reason));
    endfunction

    function void expect_seen(report_type_e rtype, int reason, string label);
      if (!report_kinds.exists(rtype * 256 + reason))
        tb_error($sformatf("%s: no %s report with reason %0d seen", label, rtype.name(), reason));
    endfunction

    // -------------------------------------------------------------------------
    // TESTS
    // -------------------------------------------------------------------------
    `include "amp_top_tests.svh"
    `include "amp_top_csr_tests.svh"
    `include "amp_top_mrt_tests.svh"
    `include "amp_top_end_tests.svh"
    `include "amp_top_cover_tests.svh"

    // -------------------------------------------------------------------------
    // START
    // -------------------------------------------------------------------------
    function new(virtual amp_top_if vif);
      this.vif = vif;
      model = new();
      errors = 0;
      first_error = "";
      admin_tag = 0;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
      model.verbose = $test$plusargs("verbose");
      any_event_seq = $test$plusargs("any_event_seq");
      foreach (heartbeat_enable[l]) heartbeat_enable[l] = 0;
      heartbeat_interval = 16;
      foreach (beat_gap_percent[l]) beat_gap_percent[l] = 0;
      rpt_bp_mode = 0;
      rpt_bp_percent = 100;
      md_bp_mode = 0;
      md_bp_percent = 100;
      stall_max = 64;
      record_reports = 0;
      gw_hold = 0;
      foreach (traffic_paused[l]) traffic_paused[l] = 0;
      models_reset();
    endfunction

    // Reset is asserted by each test, so that it has a falling edge after a random start.
    function void idle_ports();
      vif.rst_n = 1'b1;
      foreach (vif.s_tvalid[l]) begin
        vif.s_tvalid[l] = 1'b0;
        vif.s_tlast[l]  = 1'b0;
        vif.s_tdata[l]  = '0;
      end
      vif.rpt_tready = 1'b0;
      vif.md_tready = 1'b0;
      vif.s_axil_awvalid = 1'b0;
      vif.s_axil_awaddr = '0;
      vif.s_axil_wvalid = 1'b0;
      vif.s_axil_wdata = '0;
      vif.s_axil_wstrb = '0;
      vif.s_axil_bready = 1'b0;
      vif.s_axil_arvalid = 1'b0;
      vif.s_axil_araddr = '0;
      vif.s_axil_rready = 1'b0;
    endfunction

    task run();
      $display("amp_top_tb: test %s seed %0d", test_name, seed);
      idle_ports();
      for (int l = 0; l < NumLanes; l++) begin
        automatic int lane = l;
        fork
          gateway(lane);
        join_none
      end
      fork
        report_consumer();
        md_consumer();
        time_keeper();
      join_none
      if (is_register_test(test_name)) run_register_test(test_name);
      else if (is_mrt_test(test_name)) run_mrt_test(test_name);
      else if (is_end_test(test_name)) run_end_test(test_name);
      else if (is_cover_test(test_name)) run_cover_test(test_name);
      else run_test(test_name);
      finish_test();
    endtask
  endclass

endpackage
