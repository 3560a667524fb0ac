# Timer wheel alone with 16 slots and a pool of 4 entries, with free inputs under the caller
# guarantees assumed in amp_wheel_formal.
#
# pool to due: one task per property group, each asserting its group in the current cycle and
# assuming every group in the cycle before, by k-induction of depth 1. All eight close, so
# together they prove every property unbounded from reset. The file takes about five CPU-minutes
# in all, the watch task about two of them. At 16 entries the links and watch tasks did not
# finish within five minutes each, so that size is not run.
#
# cover: the steps from reset at which the solver first reaches a pushed entry due 16 buckets
# ahead, in the slot of now_bucket, that stays through an advance and fires later (11), a full
# pool (14), a drain of two slots in one advance, near and far (15), a deferral refused while
# full (17) and a push into a pool that was full (22).

[tasks]
pool
links
places
ends
phases
watch
fire
due
cover

[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
pool: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=0 -G Entries=4 --top amp_wheel_formal -F wheel_formal.f
links: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=1 -G Entries=4 --top amp_wheel_formal -F wheel_formal.f
places: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=2 -G Entries=4 --top amp_wheel_formal -F wheel_formal.f
ends: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=3 -G Entries=4 --top amp_wheel_formal -F wheel_formal.f
phases: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=4 -G Entries=4 --top amp_wheel_formal -F wheel_formal.f
watch: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=5 -G Entries=4 --top amp_wheel_formal -F wheel_formal.f
fire: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=6 -G Entries=4 --top amp_wheel_formal -F wheel_formal.f
due: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=7 -G Entries=4 --top amp_wheel_formal -F wheel_formal.f
cover: read_slang -D AMP_CFG_PROOF -U SYNTHESIS --ignore-initial -G Group=8 -G Entries=4 --top amp_wheel_formal -F wheel_formal.f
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
