// Port schedule: the match core's requests merged onto the book RAM, directory and search ports.
module amp_core_schedule
  import amp_pkg::*;
  import amp_core_pkg::*;
(
    // lookup stages
    input logic        lookup_dir_valid,
    input dir_req_t    lookup_dir_req,
    input logic        lookup_order_rd_en,
    input handle_t     lookup_order_rd_addr,
    input logic        lookup_level_rd_en,
    input level_addr_t lookup_level_rd_addr,

    // update stages
    input logic        update_dir_valid,
    input dir_req_t    update_dir_req,
    input logic        update_level_wr_en,
    input level_addr_t update_level_wr_addr,
    input level_ptr_t  update_ptr_wdata,
    input agg_qty_t    update_agg_wdata,
    input level_mrt_t  update_mrt_wdata,
    input logic        update_rec_wr_en,
    input handle_t     update_rec_wr_addr,
    input order_rec_t  update_rec_wdata,
    input logic        update_qty_wr_en,
    input handle_t     update_qty_wr_addr,
    input order_qty_t  update_qty_wdata,
    input logic        update_lnext_wr_en,
    input handle_t     update_lnext_wr_addr,
    input handle_ptr_t update_lnext_wdata,
    input logic        update_lprev_wr_en,
    input handle_t     update_lprev_wr_addr,
    input handle_ptr_t update_lprev_wdata,

    // fill loop
    input logic              fill_level_rd_en,
    input level_addr_t       fill_level_rd_addr,
    input logic              fill_level_wr_en,
    input level_addr_t       fill_level_wr_addr,
    input level_ptr_t        fill_ptr_wdata,
    input agg_qty_t          fill_agg_wdata,
    input logic              fill_search_valid,
    input level_search_req_t fill_search_req,
    input logic              fill_order_rd_en,
    input handle_t           fill_order_rd_addr,
    input logic              fill_qty_wr_en,
    input handle_t           fill_qty_wr_addr,
    input order_qty_t        fill_qty_wdata,
    input logic              fill_lnext_rd_en,
    input handle_t           fill_lnext_rd_addr,
    input logic              fill_lprev_wr_en,
    input handle_t           fill_lprev_wr_addr,
    input handle_ptr_t       fill_lprev_wdata,
    input logic              fill_dir_valid,
    input dir_req_t          fill_dir_req,
    input logic              fill_sess_push,
    input session_req_t      fill_sess_req,
    input logic              fill_free_push,
    input handle_t           fill_free_handle,
    input logic              fill_occ_push,
    input occ_req_t          fill_occ_req,
    input logic              fill_item_valid,
    input book_out_t         fill_item,

    // uncross
    input logic              uncross_busy,
    input logic              uncross_level_rd_en,
    input level_addr_t       uncross_level_rd_addr,
    input logic              uncross_level_wr_en,
    input level_addr_t       uncross_level_wr_addr,
    input level_ptr_t        uncross_ptr_wdata,
    input agg_qty_t          uncross_agg_wdata,
    input logic              uncross_search_valid,
    input level_search_req_t uncross_search_req,
    input logic              uncross_order_rd_en,
    input handle_t           uncross_order_rd_addr,
    input logic              uncross_qty_wr_en,
    input handle_t           uncross_qty_wr_addr,
    input order_qty_t        uncross_qty_wdata,
    input logic              uncross_lnext_rd_en,
    input handle_t           uncross_lnext_rd_addr,
    input logic              uncross_lnext_wr_en,
    input handle_t           uncross_lnext_wr_addr,
    input handle_ptr_t       uncross_lnext_wdata,
    input logic              uncross_lprev_wr_en,
    input handle_t           uncross_lprev_wr_addr,
    input handle_ptr_t       uncross_lprev_wdata,
    input logic              uncross_dir_valid,
    input dir_req_t          uncross_dir_req,
    input logic              uncross_sess_push,
    input session_req_t      uncross_sess_req,
    input logic              uncross_free_push,
    input handle_t           uncross_free_handle,
    input logic              uncross_occ_push,
    input occ_req_t          uncross_occ_req,
    input logic              uncross_item_valid,
    input book_out_t         uncross_item,

    // walker
    input logic              walk_level_rd_en,
    input level_addr_t       walk_level_rd_addr,
    input logic              walk_lnext_rd_en,
    input handle_t           walk_lnext_rd_addr,
    input logic              walk_search_valid,
    input level_search_req_t walk_search_req,

    // removals and items of the fill loop or the uncross, into the queues
    output logic         loop_sess_push,
    output session_req_t loop_sess_req,
    output logic         loop_free_push,
    output handle_t      loop_free_handle,
    output logic         loop_occ_push,
    output occ_req_t     loop_occ_req,
    output logic         loop_item_valid,
    output book_out_t    loop_item,

    // order directory
    output logic     dir_req_valid,
    output dir_req_t dir_req,

    // price ladder
    output logic              ptr_en,
    output logic              ptr_we,
    output level_addr_t       ptr_addr,
    output level_addr_t       ptr_rd_addr,  // ptr_addr of reads only
    output level_ptr_t        ptr_wdata,
    output logic              agg_en,
    output logic              agg_we,
    output level_addr_t       agg_addr,
    output agg_qty_t          agg_wdata,
    output logic              mrt_en,
    output logic              mrt_we,
    output level_addr_t       mrt_addr,
    output level_mrt_t        mrt_wdata,
    output logic              search_valid,
    output level_search_req_t search_req,

    // order store
    output logic        rec_en,
    output logic        rec_we,
    output handle_t     rec_addr,
    output order_rec_t  rec_wdata,
    output logic        qty_en,
    output logic        qty_we,
    output handle_t     qty_addr,
    output order_qty_t  qty_wdata,
    output logic        lnext_en,
    output logic        lnext_we,
    output handle_t     lnext_addr,
    output handle_ptr_t lnext_wdata,
    output logic        lprev_en,
    output logic        lprev_we,
    output handle_t     lprev_addr,
    output handle_ptr_t lprev_wdata
);

  // ---------------------------------------------------------------------------
  // FILL LOOP OR UNCROSS
  // ---------------------------------------------------------------------------
  logic     loop_dir_valid;
  dir_req_t loop_dir_req;

  // The uncross busy flop selects between the two, so the request paths gain
  // no compare.
  always_comb begin
    loop_dir_valid   = fill_dir_valid || uncross_dir_valid;
    loop_dir_req     = uncross_busy ? uncross_dir_req : fill_dir_req;
    loop_sess_push   = fill_sess_push || uncross_sess_push;
    loop_sess_req    = uncross_busy ? uncross_sess_req : fill_sess_req;
    loop_free_push   = fill_free_push || uncross_free_push;
    loop_free_handle = uncross_busy ? uncross_free_handle : fill_free_handle;
    loop_occ_push    = fill_occ_push || uncross_occ_push;
    loop_occ_req     = uncross_busy ? uncross_occ_req : fill_occ_req;
    loop_item_valid  = fill_item_valid || uncross_item_valid;
    loop_item        = uncross_busy ? uncross_item : fill_item;
  end

  // ---------------------------------------------------------------------------
  // BOOK PORTS
  // ---------------------------------------------------------------------------
  // The stages own fixed phases of every port. The fill loop uses the book
  // only while the stages hold its crossing order, and the uncross only while
  // they are empty, so requests never meet. The bound checker asserts it.
  logic              loop_level_rd_en;
  level_addr_t       loop_level_rd_addr;
  logic              loop_level_wr_en;
  level_addr_t       loop_level_wr_addr;
  level_ptr_t        loop_ptr_wdata;
  agg_qty_t          loop_agg_wdata;
  logic              loop_search_valid;
  level_search_req_t loop_search_req;
  logic              loop_order_rd_en;
  handle_t           loop_order_rd_addr;
  logic              loop_qty_wr_en;
  handle_t           loop_qty_wr_addr;
  order_qty_t        loop_qty_wdata;
  logic              loop_lnext_en;
  handle_t           loop_lnext_addr;
  logic              loop_lprev_wr_en;
  handle_t           loop_lprev_wr_addr;
  handle_ptr_t       loop_lprev_wdata;

  always_comb begin
    loop_level_rd_en = fill_level_rd_en || uncross_level_rd_en;
    loop_level_rd_addr = uncross_busy ? uncross_level_rd_addr : fill_level_rd_addr;
    loop_level_wr_en = fill_level_wr_en || uncross_level_wr_en;
    loop_level_wr_addr = uncross_busy ? uncross_level_wr_addr : fill_level_wr_addr;
    loop_ptr_wdata = uncross_busy ? uncross_ptr_wdata : fill_ptr_wdata;
    loop_agg_wdata = uncross_busy ? uncross_agg_wdata : fill_agg_wdata;
    loop_search_valid = fill_search_valid || uncross_search_valid;
    loop_search_req = uncross_busy ? uncross_search_req : fill_search_req;
    loop_order_rd_en = fill_order_rd_en || uncross_order_rd_en;
    loop_order_rd_addr = uncross_busy ? uncross_order_rd_addr : fill_order_rd_addr;
    loop_qty_wr_en = fill_qty_wr_en || uncross_qty_wr_en;
    loop_qty_wr_addr = uncross_busy ? uncross_qty_wr_addr : fill_qty_wr_addr;
    loop_qty_wdata = uncross_busy ? uncross_qty_wdata : fill_qty_wdata;
    loop_lnext_en = fill_lnext_rd_en || uncross_lnext_rd_en || uncross_lnext_wr_en;
    loop_lnext_addr    = !uncross_busy ? fill_lnext_rd_addr
                       : uncross_lnext_wr_en ? uncross_lnext_wr_addr : uncross_lnext_rd_addr;
    loop_lprev_wr_en = fill_lprev_wr_en || uncross_lprev_wr_en;
    loop_lprev_wr_addr = uncross_busy ? uncross_lprev_wr_addr : fill_lprev_wr_addr;
    loop_lprev_wdata = uncross_busy ? uncross_lprev_wdata : fill_lprev_wdata;
  end

  always_comb begin
    dir_req_valid = lookup_dir_valid || update_dir_valid || loop_dir_valid;
    dir_req = lookup_dir_valid ? lookup_dir_req : update_dir_valid ? update_dir_req : loop_dir_req;
  end

  // ladder
  always_comb begin
    ptr_en = lookup_level_rd_en || update_level_wr_en || loop_level_rd_en || loop_level_wr_en ||
             walk_level_rd_en;
    ptr_we = update_level_wr_en || loop_level_wr_en;
    ptr_addr  = lookup_level_rd_en ? lookup_level_rd_addr
              : update_level_wr_en ? update_level_wr_addr
              : loop_level_wr_en   ? loop_level_wr_addr
              : walk_level_rd_en   ? walk_level_rd_addr : loop_level_rd_addr;
    ptr_wdata = update_level_wr_en ? update_ptr_wdata : loop_ptr_wdata;

    // read address without the writes, for the ladder's occupied flag
    ptr_rd_addr = lookup_level_rd_en ? lookup_level_rd_addr
                : walk_level_rd_en   ? walk_level_rd_addr : loop_level_rd_addr;

    agg_en = ptr_en;
    agg_we = ptr_we;
    agg_addr = ptr_addr;
    agg_wdata = update_level_wr_en ? update_agg_wdata : loop_agg_wdata;

    mrt_en = lookup_level_rd_en || update_level_wr_en;
    mrt_we = update_level_wr_en;
    mrt_addr = lookup_level_rd_en ? lookup_level_rd_addr : update_level_wr_addr;
    mrt_wdata = update_mrt_wdata;
  end

  // the walker searches only while the fill loop and the uncross are idle
  assign search_valid = loop_search_valid || walk_search_valid;
  assign search_req   = walk_search_valid ? walk_search_req : loop_search_req;

  // order store
  always_comb begin
    rec_en = lookup_order_rd_en || loop_order_rd_en || update_rec_wr_en;
    rec_we = update_rec_wr_en;
    rec_addr  = lookup_order_rd_en ? lookup_order_rd_addr
              : update_rec_wr_en   ? update_rec_wr_addr : loop_order_rd_addr;
    rec_wdata = update_rec_wdata;

    qty_en = lookup_order_rd_en || loop_order_rd_en || update_qty_wr_en || loop_qty_wr_en;
    qty_we = update_qty_wr_en || loop_qty_wr_en;
    qty_addr  = lookup_order_rd_en ? lookup_order_rd_addr
              : update_qty_wr_en   ? update_qty_wr_addr
              : loop_qty_wr_en     ? loop_qty_wr_addr : loop_order_rd_addr;
    qty_wdata = update_qty_wr_en ? update_qty_wdata : loop_qty_wdata;

    lnext_en = lookup_order_rd_en || loop_lnext_en || update_lnext_wr_en || walk_lnext_rd_en;
    lnext_we = update_lnext_wr_en || uncross_lnext_wr_en;
    lnext_addr  = lookup_order_rd_en ? lookup_order_rd_addr
                : update_lnext_wr_en ? update_lnext_wr_addr
                : walk_lnext_rd_en   ? walk_lnext_rd_addr : loop_lnext_addr;
    lnext_wdata = update_lnext_wr_en ? update_lnext_wdata : uncross_lnext_wdata;

    lprev_en = lookup_order_rd_en || update_lprev_wr_en || loop_lprev_wr_en;
    lprev_we = update_lprev_wr_en || loop_lprev_wr_en;
    lprev_addr  = lookup_order_rd_en ? lookup_order_rd_addr
                : update_lprev_wr_en ? update_lprev_wr_addr : loop_lprev_wr_addr;
    lprev_wdata = update_lprev_wr_en ? update_lprev_wdata : loop_lprev_wdata;
  end

endmodule
