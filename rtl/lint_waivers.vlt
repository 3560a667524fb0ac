`verilator_config

// Bound checkers disable their assertions on the synchronized reset, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/amp_reset_sync.sv" -match "*second_q*"

// The beat and side counts describe the stream and book layout for the testbenches, which share
// the package; the RTL takes the same figures from its own field widths.
lint_off -rule UNUSEDPARAM -file "*/amp_pkg.sv" -match "*'NumSides'*"
lint_off -rule UNUSEDPARAM -file "*/amp_pkg.sv" -match "*'ReportBeats'*"
lint_off -rule UNUSEDPARAM -file "*/amp_pkg.sv" -match "*'MdBeats'*"

// The stream checker of the sequencer's assertions and proofs takes whole records and reads only
// the fields it checks.
lint_off -rule UNUSEDSIGNAL -file "*/amp_seq_stream_check.sv"

// The cancel checker keeps each deferral's dwell in an associative array, which takes no
// nonblocking write; the assertions read it only on later edges.
lint_off -rule BLKSEQ -file "*/amp_core_hc_sva.sv" -match "*deferral_dwell*"
