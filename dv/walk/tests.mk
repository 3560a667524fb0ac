TESTS += walk_session
walk_session_TOP  := amp_core_walk_tb
walk_session_F    := dv/walk/walk_tb.f
walk_session_ARGS := +seed=1 +test=session

TESTS += walk_mass
walk_mass_TOP  := amp_core_walk_tb
walk_mass_F    := dv/walk/walk_tb.f
walk_mass_ARGS := +seed=2 +test=mass

TESTS += walk_lane
walk_lane_TOP  := amp_core_walk_tb
walk_lane_F    := dv/walk/walk_tb.f
walk_lane_ARGS := +seed=3 +test=lane

TESTS += walk_purge
walk_purge_TOP  := amp_core_walk_tb
walk_purge_F    := dv/walk/walk_tb.f
walk_purge_ARGS := +seed=4 +test=purge

TESTS += walk_scopes
walk_scopes_TOP  := amp_core_walk_tb
walk_scopes_F    := dv/walk/walk_tb.f
walk_scopes_ARGS := +seed=5 +test=scopes

TESTS += walk_choice
walk_choice_TOP  := amp_core_walk_tb
walk_choice_F    := dv/walk/walk_tb.f
walk_choice_ARGS := +seed=6 +test=choice

TESTS += walk_empty
walk_empty_TOP  := amp_core_walk_tb
walk_empty_F    := dv/walk/walk_tb.f
walk_empty_ARGS := +seed=7 +test=empty

TESTS += walk_rate
walk_rate_TOP  := amp_core_walk_tb
walk_rate_F    := dv/walk/walk_tb.f
walk_rate_ARGS := +seed=8 +test=rate

TESTS += walk_backpressure
walk_backpressure_TOP  := amp_core_walk_tb
walk_backpressure_F    := dv/walk/walk_tb.f
walk_backpressure_ARGS := +seed=9 +test=backpressure

TESTS += walk_reset
walk_reset_TOP  := amp_core_walk_tb
walk_reset_F    := dv/walk/walk_tb.f
walk_reset_ARGS := +seed=10 +test=reset

TESTS += walk_pnr_size
walk_pnr_size_TOP  := amp_core_walk_tb
walk_pnr_size_F    := dv/walk/walk_tb_pnr.f
walk_pnr_size_ARGS := +seed=11 +test=all

TESTS += walk_proof_size
walk_proof_size_TOP  := amp_core_walk_tb
walk_proof_size_F    := dv/walk/walk_tb_proof.f
walk_proof_size_ARGS := +seed=12 +test=all
