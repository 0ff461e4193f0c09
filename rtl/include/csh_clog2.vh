// ============================================================================
// csh_clog2.vh
// Constant ceiling log2 for widths
// ============================================================================

// Returns at least 1, so a one-entry array still gets a one-bit index
function integer csh_clog2;
  input integer value;
  integer remain;
  begin
    csh_clog2 = 0;
    remain = value - 1;
    while (remain > 0) begin
      csh_clog2 = csh_clog2 + 1;
      remain = remain >> 1;
    end
    if (csh_clog2 < 1) begin
      csh_clog2 = 1;
    end
  end
endfunction
