rtl/fetch/csh_fetch_arb.v
rtl/fetch/csh_fetch_ring.v
rtl/fetch/csh_fetch_row.v
rtl/fetch/csh_fetch.v
