[gold]
read_slang -D SYNTHESIS --keep-hierarchy ../../../syn/fakeram_ports.v -f gold.f --top amp_lane_session_table
hierarchy -top amp_lane_session_table
blackbox amp_ram_1r1w*
hierarchy -top amp_lane_session_table
prep -top amp_lane_session_table
flatten

[gate]
read_slang -D SYNTHESIS --keep-hierarchy ../../../syn/fakeram_ports.v -f gate.f --top amp_lane_session_table
hierarchy -top amp_lane_session_table
blackbox amp_ram_1r1w*
hierarchy -top amp_lane_session_table
prep -top amp_lane_session_table
flatten

# The first write stage is compared through the second, which loads it only after a hit.
[match amp_lane_session_table]
gold-nomatch write_valid_s1
gate-nomatch write_valid_s1
gold-nomatch write_session_s1
gate-nomatch write_session_s1
gold-nomatch write_entry_s1
gate-nomatch write_entry_s1

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
