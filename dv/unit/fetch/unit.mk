# ============================================================================
# unit.mk
# Unit tests of the submission fetch
# ============================================================================

FETCH_TB_F := dv/unit/fetch/fetch.f

UNIT_TESTS += fetch_basic
fetch_basic_TOP   := tb_csh_fetch
fetch_basic_FLIST := $(FETCH_TB_F)
fetch_basic_SEED  := 301

UNIT_TESTS += fetch_wrap
fetch_wrap_TOP   := tb_csh_fetch
fetch_wrap_FLIST := $(FETCH_TB_F)
fetch_wrap_SEED  := 302

UNIT_TESTS += fetch_multi
fetch_multi_TOP   := tb_csh_fetch
fetch_multi_FLIST := $(FETCH_TB_F)
fetch_multi_SEED  := 303

UNIT_TESTS += fetch_credits
fetch_credits_TOP   := tb_csh_fetch
fetch_credits_FLIST := $(FETCH_TB_F)
fetch_credits_SEED  := 304

UNIT_TESTS += fetch_error
fetch_error_TOP   := tb_csh_fetch
fetch_error_FLIST := $(FETCH_TB_F)
fetch_error_SEED  := 305

UNIT_TESTS += fetch_delete
fetch_delete_TOP   := tb_csh_fetch
fetch_delete_FLIST := $(FETCH_TB_F)
fetch_delete_SEED  := 306

UNIT_TESTS += fetch_wrr
fetch_wrr_TOP   := tb_csh_fetch
fetch_wrr_FLIST := $(FETCH_TB_F)
fetch_wrr_SEED  := 307

UNIT_TESTS += fetch_reset
fetch_reset_TOP   := tb_csh_fetch
fetch_reset_FLIST := $(FETCH_TB_F)
fetch_reset_SEED  := 308

UNIT_TESTS += fetch_free_burst
fetch_free_burst_TOP   := tb_csh_fetch
fetch_free_burst_FLIST := $(FETCH_TB_F)
fetch_free_burst_SEED  := 309

UNIT_TESTS += fetch_db_race
fetch_db_race_TOP   := tb_csh_fetch
fetch_db_race_FLIST := $(FETCH_TB_F)
fetch_db_race_SEED  := 310

UNIT_TESTS += fetch_row_meet
fetch_row_meet_TOP   := tb_csh_fetch
fetch_row_meet_FLIST := $(FETCH_TB_F)
fetch_row_meet_SEED  := 311

UNIT_TESTS += fetch_rr_fair
fetch_rr_fair_TOP   := tb_csh_fetch
fetch_rr_fair_FLIST := $(FETCH_TB_F)
fetch_rr_fair_SEED  := 312
