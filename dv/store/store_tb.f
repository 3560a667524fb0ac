+incdir+dv/store
rtl/amp_pkg.sv
rtl/amp_ram_pkg.sv
rtl/amp_ram_flops.sv
rtl/amp_ram_tile_macro.sv
rtl/amp_ram_array.sv
rtl/amp_ram_sp.sv
rtl/amp_ram_1r1w.sv
rtl/amp_fifo.sv
rtl/amp_fifo_sva.sv
rtl/amp_store_free_list.sv
rtl/amp_store_session.sv
rtl/amp_order_store.sv
rtl/amp_order_store_sva.sv
dv/store/amp_order_store_tb.sv
