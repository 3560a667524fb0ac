# Bounded proofs of the book at the proof size, with every property of amp_book_formal. The
# first cycles depend on no free choice, so they are simulated and the solver starts from
# their end state with the first free event on offer. Frame numbers below count from there
# and give the last check after an event, measured by simulating the harness.
#
# empty: depth 44. The book starts empty. The first free event is checked by frame 23 and a
# second by frame 41, whatever their kinds, except a second FOK order that takes the first
# (frame 57). A third event is still in the book stages at the bound.
#
# seeded: depth 33. Six orders rest. The first free event is checked by frame 32 when it is a
# cancel, a replace that moves, keeps its place or takes up to two orders, a new order that
# rests or is rejected, or a limit, IOC or market order that takes up to two orders. Taking
# three orders needs frame 35 and a FOK order that reaches the book frame 35 or later.

[tasks]
empty
seeded

[options]
mode bmc
empty: depth 44
seeded: depth 33
vcd_sim on

[engines]
abc bmc3

[script]
empty: read_slang -D SYNTHESIS -D BOOK_SEED=0 -D BOOK_FREE_START=148 -f dv/formal/book_formal.f --top amp_book_formal
seeded: read_slang -D SYNTHESIS -D BOOK_SEED=1 -D BOOK_FREE_START=225 -f dv/formal/book_formal.f --top amp_book_formal
prep -top amp_book_formal
memory_map
opt -fast
async2sync
chformal -lower
empty: sim -clock clk -n 148 -w amp_book_formal
seeded: sim -clock clk -n 225 -w amp_book_formal
opt -fast

[files]
rtl ../../rtl
dv/formal/book_formal.f book_formal.f
dv/formal/amp_book_check.sv amp_book_check.sv
dv/formal/amp_book_mrt_check.sv amp_book_mrt_check.sv
dv/formal/amp_book_formal.sv amp_book_formal.sv
