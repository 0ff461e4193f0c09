// ============================================================================
// csh_tb_dpi.cpp
// Simulator error count for expected checker failures
// ============================================================================

#include "svdpi.h"
#include "verilated.h"

extern "C" int csh_tb_error_count() { return Verilated::threadContextp()->errorCount(); }

extern "C" void csh_tb_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }

extern "C" void csh_tb_error_clear() { Verilated::threadContextp()->errorCount(0); }
