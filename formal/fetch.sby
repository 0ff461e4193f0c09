# ============================================================================
# fetch.sby
# Fetch pointer, slot and in-flight proofs
# ============================================================================

[tasks]
cover
cover_offer
prove  smt
ind    smt
ind_bw
layer_a
layer_b
pdr
bmc         bounded
bmc_deep    bounded
bmc_props

[options]
cover: mode cover
cover: depth 16
cover_offer: mode cover
cover_offer: depth 15
smt: mode prove
prove: depth 4
ind: depth 2
pdr: mode prove
ind_bw: mode prove
ind_bw: depth 2
layer_a: mode prove
layer_a: depth 2
layer_b: mode prove
layer_b: depth 2
bounded: mode bmc
bmc_props: mode bmc
bmc_props: depth 16
bmc: depth 9
bmc_deep: depth 11
timeout 840

[engines]
cover: smtbmc yices
cover_offer: smtbmc yices
smt: smtbmc yices
pdr: abc pdr
bounded: smtbmc yices
bmc_props: smtbmc yices
ind_bw: smtbmc bitwuzla
layer_a: smtbmc yices
layer_b: smtbmc yices

[script]
read_slang -I include -f fetch.f --top csh_fetch_formal
prep -top csh_fetch_formal
flatten
memory_map -formal
opt_clean
pdr: techmap
pdr: opt -fast
setundef -anyseq
chformal -assume2assert c:*m_rsv_count
bmc_props: chformal -remove -assert c:*a_pickq_shape c:*a_pickd_shape c:*a_hrdq_shape c:*a_init_row c:*a_pq_qid c:*a_pick_rd c:*a_rows_owed c:*a_pend_count c:*a_pickd_count c:*a_sqt_valid c:*a_c1_one c:*a_c1_qid c:*a_hrdq_room c:*a_retire_qids c:*a_retire_bypass c:*a_retire_read c:*a_ring_used c:*a_ring_credits c:*a_ring_total c:*a_slot_reserved c:*a_slot_clean c:*a_slot_owed c:*a_run_sqid c:*a_run_group c:*a_run_table c:*a_ring_busy c:*a_out_sqid c:*a_hrdq_runs c:*a_hrdq_slots c:*a_rows_match c:*a_busy_ops c:*a_create_want c:*a_lookup_want c:*a_not_ready c:*a_stale c:*a_in_flight c:*a_nothing_held c:*a_known_size c:*a_known_used c:*a_ptr_order c:*a_stale_tail c:*a_submitted c:*a_pick_live c:*a_pick_queued c:*a_pick_reading c:*a_pick_tail c:*a_c2_fields c:*a_held_max
cover: chformal -remove -assert c:*a_pickq_shape c:*a_pickd_shape c:*a_hrdq_shape c:*a_init_row c:*a_pq_qid c:*a_pick_rd c:*a_rows_owed c:*a_pend_count c:*a_pickd_count c:*a_sqt_valid c:*a_c1_one c:*a_c1_qid c:*a_hrdq_room c:*a_retire_qids c:*a_retire_bypass c:*a_retire_read c:*a_ring_used c:*a_ring_credits c:*a_ring_total c:*a_slot_reserved c:*a_slot_clean c:*a_slot_owed c:*a_run_sqid c:*a_run_group c:*a_run_table c:*a_ring_busy c:*a_out_sqid c:*a_hrdq_runs c:*a_hrdq_slots c:*a_rows_match c:*a_busy_ops c:*a_create_want c:*a_lookup_want c:*a_not_ready c:*a_stale c:*a_in_flight c:*a_nothing_held c:*a_known_size c:*a_known_used c:*a_ptr_order c:*a_stale_tail c:*a_submitted c:*a_pick_live c:*a_pick_queued c:*a_pick_reading c:*a_pick_tail c:*a_c2_fields c:*a_held_max
cover_offer: chformal -remove -assert
cover_offer: chformal -remove -cover c:*c_head_wrap c:*c_head_wrap_twice
layer_a: chformal -remove -assert c:*a_ring_credits c:*a_ring_total c:*a_pick_tail c:*a_retire_qids c:*a_ring_used c:*a_slot_reserved c:*a_slot_clean c:*a_slot_owed c:*a_hrdq_runs c:*a_hrdq_slots c:*a_ring_busy c:*a_out_sqid c:*a_run_sqid c:*a_run_group c:*a_rows_match c:*a_not_ready c:*a_stale c:*a_stale_tail c:*a_in_flight c:*a_nothing_held c:*a_known_size c:*a_known_used c:*a_ptr_order c:*a_ptr_tail c:*a_submitted c:*a_pick_live c:*a_pick_queued c:*a_pick_reading c:*a_c2_fields c:*a_held_max c:*a_offer_submitted c:*a_pop_submitted c:*a_retire_bypass c:*a_retire_read c:*a_run_table c:*a_row_read c:*a_retired_read c:*a_issued_read c:*a_c2_row_fresh c:*a_r1_retired_fresh c:*a_r1_issued_fresh c:*a_credit_pend c:*a_credit_sum c:*a_ready_written c:*a_issued_copy c:*a_owed_exact c:*a_inflight_max c:*a_ptr_range c:*a_head_ptr_tail c:*a_slot_head c:*a_idle_ring c:*a_idle_cmd c:*a_cmd_hold c:*a_cmd_sqid
layer_b: chformal -remove -assert c:*a_known_size c:*a_known_used c:*a_ptr_order c:*a_ptr_tail c:*a_stale_tail c:*a_submitted c:*a_pick_tail c:*a_c2_fields c:*a_offer_submitted c:*a_pop_submitted c:*a_run_table c:*a_ptr_range c:*a_head_ptr_tail c:*a_slot_head c:*a_rows_match c:*a_not_ready c:*a_stale c:*a_in_flight c:*a_nothing_held c:*a_retire_bypass c:*a_retire_read c:*a_retire_qids c:*a_row_read c:*a_retired_read c:*a_issued_read c:*a_c2_row_fresh c:*a_r1_retired_fresh c:*a_r1_issued_fresh c:*a_credit_sum c:*a_ready_written c:*a_issued_copy c:*a_owed_exact c:*a_inflight_max c:*a_idle_ring c:*a_idle_cmd c:*a_pick_live c:*a_pick_queued c:*a_pick_reading

[files]
include rtl/include
formal/fetch.f
rtl/common/csh_fifo.v
rtl/common/csh_ffs.v
rtl/common/csh_rr_arb.v
rtl/fetch/csh_fetch_arb.v
rtl/fetch/csh_fetch_ring.v
rtl/fetch/csh_fetch_row.v
rtl/fetch/csh_fetch.v
formal/csh_formal_ram_sp.v
formal/csh_formal_ram_1r1w.v
formal/csh_fetch_props.sv
formal/csh_fetch_ring_props.sv
dv/chk/csh_fetch_formal_binds.sv
formal/csh_fetch_formal.sv
