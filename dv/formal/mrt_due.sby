[tasks]
due
due_cover

[options]
due: mode prove
due: depth 4
due_cover: mode cover
due_cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -f dv/formal/mrt_formal.f --top amp_mrt_due_formal
prep -top amp_mrt_due_formal
memory_map
opt -fast
async2sync
chformal -lower

[files]
rtl ../../rtl
dv/formal/mrt_formal.f mrt_formal.f
dv/formal/amp_mrt_due_formal.sv amp_mrt_due_formal.sv
