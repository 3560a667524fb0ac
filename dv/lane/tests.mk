TESTS += lane_basic
lane_basic_TOP  := amp_lane_checker_tb
lane_basic_F    := dv/lane/lane_tb.f
lane_basic_ARGS := +seed=1 +test=basic

TESTS += lane_reasons
lane_reasons_TOP  := amp_lane_checker_tb
lane_reasons_F    := dv/lane/lane_tb.f
lane_reasons_ARGS := +seed=1 +test=reasons

TESTS += lane_crc_vectors
lane_crc_vectors_TOP  := amp_lane_checker_tb
lane_crc_vectors_F    := dv/lane/lane_tb.f
lane_crc_vectors_ARGS := +seed=1 +test=crc_vectors

TESTS += lane_bitflip
lane_bitflip_TOP  := amp_lane_checker_tb
lane_bitflip_F    := dv/lane/lane_tb.f
lane_bitflip_ARGS := +seed=1 +test=bitflip

TESTS += lane_truncate
lane_truncate_TOP  := amp_lane_checker_tb
lane_truncate_F    := dv/lane/lane_tb.f
lane_truncate_ARGS := +seed=1 +test=truncate

TESTS += lane_overlong
lane_overlong_TOP  := amp_lane_checker_tb
lane_overlong_F    := dv/lane/lane_tb.f
lane_overlong_ARGS := +seed=1 +test=overlong

TESTS += lane_type
lane_type_TOP  := amp_lane_checker_tb
lane_type_F    := dv/lane/lane_tb.f
lane_type_ARGS := +seed=1 +test=type

TESTS += lane_reserved
lane_reserved_TOP  := amp_lane_checker_tb
lane_reserved_F    := dv/lane/lane_tb.f
lane_reserved_ARGS := +seed=1 +test=reserved

TESTS += lane_field
lane_field_TOP  := amp_lane_checker_tb
lane_field_F    := dv/lane/lane_tb.f
lane_field_ARGS := +seed=1 +test=field

TESTS += lane_session
lane_session_TOP  := amp_lane_checker_tb
lane_session_F    := dv/lane/lane_tb.f
lane_session_ARGS := +seed=1 +test=session

TESTS += lane_timestamp
lane_timestamp_TOP  := amp_lane_checker_tb
lane_timestamp_F    := dv/lane/lane_tb.f
lane_timestamp_ARGS := +seed=1 +test=timestamp

TESTS += lane_linerate
lane_linerate_TOP  := amp_lane_checker_tb
lane_linerate_F    := dv/lane/lane_tb.f
lane_linerate_ARGS := +seed=1 +test=linerate

TESTS += lane_backpressure
lane_backpressure_TOP  := amp_lane_checker_tb
lane_backpressure_F    := dv/lane/lane_tb.f
lane_backpressure_ARGS := +seed=1 +test=backpressure

TESTS += lane_reset
lane_reset_TOP  := amp_lane_checker_tb
lane_reset_F    := dv/lane/lane_tb.f
lane_reset_ARGS := +seed=1 +test=reset

TESTS += lane_hazard
lane_hazard_TOP  := amp_lane_checker_tb
lane_hazard_F    := dv/lane/lane_tb.f
lane_hazard_ARGS := +seed=1 +test=hazard

TESTS += lane_random_1
lane_random_1_TOP  := amp_lane_checker_tb
lane_random_1_F    := dv/lane/lane_tb.f
lane_random_1_ARGS := +seed=1 +test=random

TESTS += lane_random_2
lane_random_2_TOP  := amp_lane_checker_tb
lane_random_2_F    := dv/lane/lane_tb.f
lane_random_2_ARGS := +seed=2 +test=random

TESTS += lane_random_3
lane_random_3_TOP  := amp_lane_checker_tb
lane_random_3_F    := dv/lane/lane_tb.f
lane_random_3_ARGS := +seed=3 +test=random
