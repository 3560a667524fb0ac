// Report items of the update stages: the item list of each event and one item a cycle out.
module amp_core_update_items
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    // stage 6 outcome
    input book_ev_t event_6,
    input logic     rest_new,
    input logic     drop_new,
    input logic     move,
    input logic     stopped,
    input logic     by_handle,
    input logic     fill_go,

    output item_e   [ItemsPerEvent-1:0] items,
    output logic    [              1:0] item_count,
    output reason_e                     cancel_reason,

    // stage registers
    input logic     valid_q [    UpdateStages],
    input book_ev_t event_q [    UpdateStages],
    input update_t  update_q[1:UpdateStages-1],
    input update_t  update_7,

    output logic      item_valid,
    output book_out_t item
);

  // ---------------------------------------------------------------------------
  // STAGE 6: ITEM LIST
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (event_6.vev.ev.msg.order_type)
      ORD_FOK:    cancel_reason = RSN_FOK_KILL;
      ORD_MARKET: cancel_reason = RSN_MARKET_REMAIN;
      default:    cancel_reason = RSN_IOC_REMAINDER;
    endcase
  end

  always_comb begin
    for (int k = 0; k < ItemsPerEvent; k++) begin
      items[k] = ITEM_NONE;
    end
    item_count = 2'd0;
    unique case (event_6.action)
      ACT_REJECT: begin
        items[0]   = ITEM_REJECT;
        item_count = 2'd1;
      end
      ACT_REST: begin
        items[0]   = ITEM_ACK_NEW;
        items[1]   = ITEM_NEW_LEVEL;
        item_count = 2'd2;
      end
      ACT_NO_REST: begin
        items[0]   = ITEM_ACK_NEW;
        items[1]   = ITEM_CANCELLED;
        item_count = 2'd2;
      end
      ACT_FILL_NEW: begin
        if (rest_new) begin
          items[0]   = ITEM_NEW_LEVEL;
          item_count = 2'd1;
        end else if (drop_new) begin
          items[0]   = ITEM_CANCELLED;
          item_count = 2'd1;
        end
      end
      ACT_CANCEL: begin
        items[0]   = by_handle ? ITEM_CANCELLED : ITEM_ACK_CANCEL;
        items[1]   = ITEM_OLD_LEVEL;
        item_count = 2'd2;
      end
      ACT_DEFER: begin
        items[0]   = ITEM_DEFERRED;
        item_count = 2'd1;
      end
      ACT_LATE: begin
        items[0]   = ITEM_DEFER_LATE;
        item_count = 2'd1;
      end
      ACT_REPLACE_FILLED: begin
        items[0]   = ITEM_CANCELLED;
        items[1]   = ITEM_OLD_LEVEL;
        item_count = 2'd2;
      end
      ACT_KEEP, ACT_REQUEUE: begin
        items[0]   = ITEM_ACK_REPLACE;
        items[1]   = ITEM_NEW_LEVEL;
        item_count = 2'd2;
      end
      ACT_MOVE: begin
        items[0]   = ITEM_ACK_REPLACE;
        items[1]   = ITEM_OLD_LEVEL;
        items[2]   = ITEM_NEW_LEVEL;
        item_count = 2'd3;
      end
      ACT_FILL_REPLACE: begin
        items[0] = ITEM_OLD_LEVEL;
        if (move) begin
          items[1]   = ITEM_NEW_LEVEL;
          item_count = 2'd2;
        end else if (stopped) begin
          items[0]   = ITEM_CANCELLED;
          items[1]   = ITEM_OLD_LEVEL;
          item_count = 2'd2;
        end else begin
          item_count = 2'd1;
        end
      end
      ACT_ADMIN: begin
        items[0] = ITEM_ADMIN;
        if (event_6.vev.ev.admin.op == ADM_STATE && event_6.vev.admin_status == CMT_OK) begin
          items[1]   = ITEM_STATE;
          item_count = 2'd2;
        end else begin
          item_count = 2'd1;
        end
      end
      ACT_SUMMARY: begin
        items[0]   = ITEM_SUMMARY;
        item_count = 2'd1;
      end
      default: begin
        item_count = 2'd0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // REPORTS, ONE ITEM A CYCLE FROM STAGE 7
  // ---------------------------------------------------------------------------
  // The head item of a crossing order leaves in stage 6, ahead of its fills.
  book_out_t head_item;

  always_comb begin
    report_t report;
    if (event_6.op == OP_NEW) begin
      report        = message_report(event_6.vev, RPT_ACK_NEW, RSN_NONE);
      report.leaves = event_6.vev.ev.msg.qty;
    end else begin
      report            = message_report(event_6.vev, RPT_ACK_REPLACE, RSN_NONE);
      report.order_type = event_6.rec.order_type;
      report.leaves     = event_6.new_leaves;
      report.filled     = event_6.qty.filled;
    end
    head_item = report_item(report, 1'b0);
  end

  always_comb begin
    item_valid = 1'b0;
    item       = '0;
    if (fill_go) begin
      item_valid = 1'b1;
      item       = head_item;
    end else begin
      for (int k = 1; k < UpdateStages; k++) begin
        if (valid_q[k] && update_q[k].item_count > 2'(k - 1)) begin
          item_valid = 1'b1;
          item = build_item(
            update_q[k].items[k-1],
            event_q[k],
            k == 1 ? update_7 : update_q[k],
            update_q[k].item_count == 2'(k)
          );
        end
      end
    end
  end

  logic unused_fields;

  assign unused_fields = ^event_6;

endmodule
