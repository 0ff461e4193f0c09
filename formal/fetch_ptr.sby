# ============================================================================
# fetch_ptr.sby
# Fetch pointer proof over the reference staging ring
# ============================================================================

[tasks]
prove
pipe
rows
order
head
bmc
cover

[options]
prove: mode prove
prove: depth 2
pipe: mode prove
pipe: depth 2
rows: mode prove
rows: depth 2
head: mode prove
head: depth 2
order: mode prove
order: depth 2
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20
timeout 840

[engines]
prove: smtbmc bitwuzla
pipe: smtbmc bitwuzla
rows: smtbmc bitwuzla
order: smtbmc bitwuzla
head: smtbmc bitwuzla
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I include -D CSH_FETCH_RING_REFERENCE -f fetch_ptr.f --top csh_fetch_ptr_formal
prep -top csh_fetch_ptr_formal
flatten
memory_map -formal
opt_clean
setundef -anyseq
prove: chformal -remove -assert c:*a_slot_head
bmc: chformal -remove -assert c:*a_slot_head
pipe: chformal -remove -assert t:* c:*a_pickq_shape c:*a_pickd_shape %u c:*a_hrdq_shape %u c:*a_init_row %u c:*a_pq_qid %u c:*a_pick_rd %u c:*a_rows_owed %u c:*a_pend_count %u c:*a_pickd_count %u c:*a_sqt_valid %u c:*a_c1_one %u c:*a_c1_qid %u c:*a_hrdq_room %u c:*a_busy_ops %u c:*a_create_want %u c:*a_lookup_want %u c:*a_pick_rd_qid %u %d
rows: chformal -assert2assume c:*a_pickq_shape c:*a_pickd_shape c:*a_hrdq_shape c:*a_init_row c:*a_pq_qid c:*a_pick_rd c:*a_rows_owed c:*a_pend_count c:*a_pickd_count c:*a_sqt_valid c:*a_c1_one c:*a_c1_qid c:*a_hrdq_room c:*a_busy_ops c:*a_create_want c:*a_lookup_want c:*a_pick_rd_qid
rows: chformal -remove -assert t:* c:*a_retire_qids c:*a_retire_bypass %u c:*a_retire_read %u c:*a_rows_match %u c:*a_row_read %u c:*a_retired_read %u c:*a_issued_read %u c:*a_r1_retired_fresh %u c:*a_r1_issued_fresh %u c:*a_issued_copy %u c:*a_owed_exact %u c:*a_ready_written %u c:*a_inflight_max %u c:*a_credit_pend %u c:*a_credit_sum %u c:*a_ring_credits %u c:*a_ring_used %u c:*a_ring_total %u c:*a_in_flight %u c:*a_nothing_held %u c:*a_held_max %u c:*a_out_sqid %u c:*a_not_ready %u %d
order: chformal -remove -assert c:*a_slot_head
order: chformal -assert2assume c:*a_pickq_shape c:*a_pickd_shape c:*a_hrdq_shape c:*a_init_row c:*a_pq_qid c:*a_pick_rd c:*a_rows_owed c:*a_pend_count c:*a_pickd_count c:*a_sqt_valid c:*a_c1_one c:*a_c1_qid c:*a_hrdq_room c:*a_busy_ops c:*a_create_want c:*a_lookup_want c:*a_pick_rd_qid
head: chformal -assert2assume c:*a_pickq_shape c:*a_pickd_shape c:*a_hrdq_shape c:*a_init_row c:*a_pq_qid c:*a_pick_rd c:*a_rows_owed c:*a_pend_count c:*a_pickd_count c:*a_sqt_valid c:*a_c1_one c:*a_c1_qid c:*a_hrdq_room c:*a_busy_ops c:*a_create_want c:*a_lookup_want c:*a_pick_rd_qid
head: chformal -remove -assert t:* c:*a_ptr_range c:*a_head_ptr_tail %u c:*a_ptr_order %u c:*a_ptr_tail %u c:*a_stale_tail %u c:*a_pop_submitted %u c:*a_rsv_next %u c:*a_rsv_inside %u c:*a_not_ready %u c:*a_stale %u c:*a_known_size %u c:*a_known_used %u c:*a_pick_live %u c:*a_pick_queued %u c:*a_pick_reading %u c:*a_pick_tail %u c:*a_c2_fields %u c:*a_c2_row_fresh %u c:*a_rows_match %u c:*a_row_read %u c:*a_ring_total %u c:*a_out_sqid %u c:*a_nothing_held %u %d
cover: chformal -remove -assert

[files]
include rtl/include
formal/fetch_ptr.f
rtl/common/csh_fifo.v
rtl/common/csh_ffs.v
rtl/common/csh_rr_arb.v
rtl/fetch/csh_fetch_arb.v
formal/csh_formal_fetch_ring.v
rtl/fetch/csh_fetch.v
formal/csh_formal_ram_1r1w.v
formal/csh_fetch_props.sv
dv/chk/csh_fetch_formal_binds.sv
formal/csh_fetch_ptr_formal.sv
