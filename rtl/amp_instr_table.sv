// Live and shadow instrument tables in flops with their read and write ports.
module amp_instr_table
  import amp_pkg::*;
  import amp_instr_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // event read, same cycle
    input  instr_t                              event_rd_instrument,
    output instr_live_t                         event_rd_entry,
    // admin reads, same cycle
    output instr_cfg_t                          admin_rd_shadow,
    input  instr_t                              walk_rd_instrument,
    output dwell_t                              walk_rd_dwell,
    // live writes
    input  logic                                commit_wr_en,
    input  instr_t                              commit_wr_instrument,
    input  instr_cfg_t                          commit_wr_cfg,
    input  instr_derived_t                      commit_wr_derived,
    input  logic                                state_wr_en,
    input  instr_t                              state_wr_instrument,
    input  trading_state_e                      state_wr_state,
    input  logic                                ref_wr_en,
    input  instr_t                              ref_wr_instrument,
    input  price_t                              ref_wr_price,
    input  logic                                clear_wr_en,
    input  instr_t                              clear_wr_instrument,
    input  logic           [ClearFromWidth-1:0] clear_wr_value,
    // software shadow port
    input  shadow_write_t                       shadow_wr,
    input  logic                                shadow_rd_en,
    input  instr_t                              shadow_rd_instrument,
    input  logic           [               3:0] shadow_rd_field,
    output logic           [              31:0] shadow_rd_data,
    // software live port
    input  logic                                live_rd_en,
    input  instr_t                              live_rd_instrument,
    input  logic           [               3:0] live_rd_field,
    output logic           [              31:0] live_rd_data,
    // live settings for walks
    input  logic                                cfg_rd_en,
    input  instr_t                              cfg_rd_instrument,
    output event_cfg_t                          cfg_rd_data,
    output trading_state_e                      instr_state         [NumInstruments]
);

  // Index width covers every value of instr_t, so a wide index never reads past the array.
  localparam int unsigned TableDepth = 2 ** InstrWidth;

  // shadow field word indices
  localparam logic [3:0] FieldTick = 4'd0;
  localparam logic [3:0] FieldLot = 4'd1;
  localparam logic [3:0] FieldBandLow = 4'd2;
  localparam logic [3:0] FieldBandHigh = 4'd3;
  localparam logic [3:0] FieldMaxQty = 4'd4;
  localparam logic [3:0] FieldRefPrice = 4'd5;
  localparam logic [3:0] FieldDwell = 4'd6;
  localparam logic [3:0] FieldModes = 4'd7;
  localparam logic [3:0] FieldState = 4'd8;

  instr_live_t live_q  [TableDepth];
  instr_cfg_t  shadow_q[TableDepth];

  // ---------------------------------------------------------------------------
  // LIVE TABLE
  // ---------------------------------------------------------------------------
  // Reset gives an all-zero halted entry whose derived fields match a zero dwell.
  localparam instr_live_t LiveReset = '{
      state: TS_HALTED,
      cfg: '0,
      derived: '{mrt_clear_from: ClearFromWidth'(1), default: '0}
  };

  for (genvar entry = 0; entry < TableDepth; entry++) begin : g_live
    logic commit_hit;
    logic state_hit;
    logic clear_hit;
    logic ref_hit;

    assign commit_hit = commit_wr_en && commit_wr_instrument == instr_t'(entry);
    assign state_hit  = state_wr_en && state_wr_instrument == instr_t'(entry);
    assign clear_hit  = clear_wr_en && clear_wr_instrument == instr_t'(entry);
    assign ref_hit    = ref_wr_en && ref_wr_instrument == instr_t'(entry);

    instr_live_t entry_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q <= LiveReset;
      end else begin
        if (commit_hit) begin
          entry_q.cfg     <= commit_wr_cfg;
          entry_q.derived <= commit_wr_derived;
        end
        if (state_hit) begin
          entry_q.state <= state_wr_state;
        end
        if (clear_hit) begin
          entry_q.derived.mrt_clear_from <= clear_wr_value;
        end
        if (ref_hit) begin
          entry_q.cfg.ref_price <= ref_wr_price;
        end
      end
    end

    assign live_q[entry] = entry_q;
  end

  assign event_rd_entry = live_q[event_rd_instrument];
  assign walk_rd_dwell  = live_q[walk_rd_instrument].cfg.dwell;

  for (genvar index = 0; index < NumInstruments; index++) begin : g_state_out
    assign instr_state[index] = live_q[index].state;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rd_data <= live_event_cfg(LiveReset);
    end else if (cfg_rd_en) begin
      cfg_rd_data <= live_event_cfg(live_q[cfg_rd_instrument]);
    end
  end

  // ---------------------------------------------------------------------------
  // SHADOW TABLE
  // ---------------------------------------------------------------------------
  for (genvar entry = 0; entry < TableDepth; entry++) begin : g_shadow
    logic write_hit;

    assign write_hit = shadow_wr.valid && shadow_wr.instrument == instr_t'(entry);

    instr_cfg_t entry_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q <= '0;
      end else if (write_hit) begin
        case (shadow_wr.field)
          FieldTick:     entry_q.tick <= price_t'(shadow_wr.data);
          FieldLot:      entry_q.lot <= qty_t'(shadow_wr.data);
          FieldBandLow:  entry_q.band_low <= price_t'(shadow_wr.data);
          FieldBandHigh: entry_q.band_high <= price_t'(shadow_wr.data);
          FieldMaxQty:   entry_q.max_qty <= qty_t'(shadow_wr.data);
          FieldRefPrice: entry_q.ref_price <= price_t'(shadow_wr.data);
          FieldDwell:    entry_q.dwell <= dwell_t'(shadow_wr.data);
          FieldModes: begin
            entry_q.mrt_mode <= mrt_mode_e'(shadow_wr.data[1:0]);
            entry_q.stp_mode <= stp_mode_e'(shadow_wr.data[5:4]);
          end
          default:       ;
        endcase
      end
    end

    assign shadow_q[entry] = entry_q;
  end

  assign admin_rd_shadow = shadow_q[event_rd_instrument];

  // ---------------------------------------------------------------------------
  // SOFTWARE READS
  // ---------------------------------------------------------------------------
  // Both ports return words in the order of the shadow registers, and word 8 is the live state.
  function automatic logic [31:0] table_word(instr_cfg_t cfg, trading_state_e state,
                                             logic [3:0] field);
    case (field)
      FieldTick:     return 32'(cfg.tick);
      FieldLot:      return 32'(cfg.lot);
      FieldBandLow:  return 32'(cfg.band_low);
      FieldBandHigh: return 32'(cfg.band_high);
      FieldMaxQty:   return 32'(cfg.max_qty);
      FieldRefPrice: return 32'(cfg.ref_price);
      FieldDwell:    return 32'(cfg.dwell);
      FieldModes:    return {26'd0, cfg.stp_mode, 2'd0, cfg.mrt_mode};
      FieldState:    return {30'd0, state};
      default:       return '0;
    endcase
  endfunction

  // A read and a commit to the same entry in one cycle return the entry before the commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_rd_data <= '0;
    end else if (shadow_rd_en) begin
      shadow_rd_data <= table_word(shadow_q[shadow_rd_instrument],
                                   live_q[shadow_rd_instrument].state, shadow_rd_field);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_rd_data <= '0;
    end else if (live_rd_en) begin
      live_rd_data <= table_word(live_q[live_rd_instrument].cfg, live_q[live_rd_instrument].state,
                                 live_rd_field);
    end
  end

endmodule
