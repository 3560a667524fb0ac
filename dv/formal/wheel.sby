# Timer wheel alone at the proof size (16 slots, 16 pool entries), with free inputs under the
# caller guarantees assumed in amp_wheel_formal.
#
# bounded: every property of the harness, from reset to depth 10 (abc bmc3, about 2.5 minutes
# on one core). That covers two pushes four cycles apart, or one push followed by an advance
# and the drain of its entry.
#
# pool: unbounded k-induction of one entry per place, the pool total, the spare refill, the
# in-use count, the full flag and the high-water register, given that every other property
# held in the cycle before. The other groups (links, places, ends, phases, watch, fire) are
# inductive the same way but did not finish within four minutes each, so they are checked by
# the bounded task only and are left out of the task list.

[tasks]
bounded
pool

[options]
bounded: mode bmc
bounded: depth 10
pool: mode prove
pool: depth 1

[engines]
bounded: abc bmc3
pool: smtbmc yices

[script]
bounded: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=7 --top amp_wheel_formal -F wheel_formal.f
pool: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=0 --top amp_wheel_formal -F wheel_formal.f
prep -top amp_wheel_formal
memory_map
opt -fast
async2sync
dffunmap

[files]
wheel_formal.f
../../rtl/amp_pkg.sv
../../rtl/amp_ram_pkg.sv
../../rtl/amp_ram_flops.sv
../../rtl/amp_ram_tile_macro.sv
../../rtl/amp_ram_array.sv
../../rtl/amp_ram_sp.sv
../../rtl/amp_fifo.sv
../../rtl/amp_mrt_wheel.sv
amp_wheel_formal.sv
