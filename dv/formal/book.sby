# Bounded proofs of the book at the proof size, with every property of amp_book_formal. The
# first cycles depend on no free choice, so they are simulated and the solver starts from
# their end state with the first free event on offer. Frame numbers below count from there
# and give the last check after an event, measured by simulating the harness.
#
# empty: depth 43 in empty_full, which make formal-full runs, and depth 25 in CI. The book
# starts empty. The first free event is checked by frame 24. A second event is checked by
# frame 37 when it is a cancel, a replace or a new order that rests or is rejected, and by
# frame 42 when it takes the first order. A FOK order that takes it needs frame 58 and a mass
# cancel that cancels it frame 57.
#
# seeded: depth 35. Six orders rest. The first free event is checked by frame 34 when it is a
# cancel, a replace, a new order that rests or is rejected, or a limit, IOC or market order
# that takes up to two orders. Taking three orders needs frame 38, a FOK order that reaches
# the book frame 46 and a mass cancel that cancels frame 51.
#
# deferred: depth 40. Six orders rest in defer mode with STP cancel both and a dwell of 3 ns,
# and four cancels wait in the wheel, two due in the bucket that starts at 2^32 and two due a
# bucket later. A first free event before 2^32 is checked by frame 21 when it is a cancel or a
# replace and by frame 23 when it is a new order, with STP or not. A mass cancel defers its
# first order by frame 38. A first free event at or after 2^32, a time event included, fires
# the two due cancels, checked by frames 25 and 29, and the two cancels not yet due would be
# checked by frame 37 if they fired as well. A due bucket rounded down was found at frame 27.
#
# On one core each task spends about four minutes in Yosys, and abc bmc3 then takes about three
# minutes for empty at depth 43, three for seeded and seven for deferred. Each further frame
# costs more than the one before, and empty at depth 25 takes ten seconds in bmc3. smtbmc with
# yices and btormc were slower than bmc3 on these tasks, and so were its glucose and CaDiCaL
# options.
#
# free: the free list alone, proved by 1-induction in under a minute, for a caller that frees
# only handles it holds. The harness states it as distinct handles and a total, because the
# per-handle place count of handle_on_one_list did not finish its induction step in ten
# minutes with yices or bitwuzla.

[tasks]
empty : empty_book default
seeded : default
deferred : default
free : default
empty_full : empty_book

[options]
~free: mode bmc
free: mode prove
free: depth 1
empty: depth 25
empty_full: depth 43
seeded: depth 35
deferred: depth 40
vcd_sim on

[engines]
~free: abc bmc3
free: smtbmc bitwuzla

[script]
empty_book: read_slang -D SYNTHESIS -D BOOK_SEED=0 -D BOOK_FREE_START=171 -f dv/formal/book_formal.f --top amp_book_formal
seeded: read_slang -D SYNTHESIS -D BOOK_SEED=1 -D BOOK_FREE_START=246 -f dv/formal/book_formal.f --top amp_book_formal
deferred: read_slang -D SYNTHESIS -D BOOK_SEED=2 -D BOOK_FREE_START=308 -f dv/formal/book_formal.f --top amp_book_formal
free: read_slang -D SYNTHESIS -D AMP_CFG_PROOF rtl/amp_pkg.sv rtl/amp_ram_pkg.sv rtl/amp_ram_flops.sv rtl/amp_ram_tile_macro.sv rtl/amp_ram_array.sv rtl/amp_ram_sp.sv rtl/amp_fifo.sv rtl/amp_store_free_list.sv amp_book_free_formal.sv --top amp_book_free_formal
~free: prep -top amp_book_formal
free: prep -top amp_book_free_formal
memory_map
opt -fast
async2sync
chformal -lower
empty_book: sim -clock clk -n 171 -w amp_book_formal
seeded: sim -clock clk -n 246 -w amp_book_formal
deferred: sim -clock clk -n 308 -w amp_book_formal
opt -fast

[files]
rtl ../../rtl
dv/formal/book_formal.f book_formal.f
dv/formal/amp_book_check.sv amp_book_check.sv
dv/formal/amp_book_mrt_check.sv amp_book_mrt_check.sv
dv/formal/amp_book_formal.sv amp_book_formal.sv
amp_book_free_formal.sv
