# ============================================================================
# gl.mk
# Gate-level checks of the synthesized netlist
# ============================================================================

BUILD        ?= build
GL_BUILD     := $(BUILD)/gl
GL_NETLIST   := $(BUILD)/syn/results/asap7/csh_nvme/base/1_2_yosys.v
GL_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_FLIST     := dv/gl/gl.f
GL_TESTS     := read_one write_basic
GL_TIMEOUT   ?= 7200
GL_RESET_TB  := dv/gl/csh_gl_reset_tb.v

.PHONY: gl-test gl-reset gl-netlist

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
# The netlist is never built here, because synthesis always starts clean and
# takes several minutes. A netlist older than any file under rtl or syn is
# refused, so the checks never report on a design other than the one in the
# tree.
gl-netlist:
	@test -n "$(FLOW_HOME)" -a -d "$(GL_CELL_DIR)" || { \
	  echo "ERROR FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	@test -f $(GL_NETLIST) || { \
	  echo "ERROR netlist $(GL_NETLIST) missing, run make synth first"; exit 1; }
	@stale=$$(find rtl syn -type f -newer $(GL_NETLIST) | head -1); \
	test -z "$$stale" || { \
	  echo "ERROR netlist is older than $$stale, run make synth first"; exit 1; }

# ----------------------------------------------------------------------------
# Top-level tests on the netlist
# ----------------------------------------------------------------------------
# Seeds and plusargs come from the top-level test list. No known issue is
# excused here, so every listed test must print TEST PASSED. Each test then
# runs on the RTL with the same seed, and the two port logs must match.
gl-test: gl-netlist
	$(call initval_list,$(GL_TESTS),$(GL_BUILD)/gl_tests.txt)
	@$(PYTHON) scripts/run_tests.py --build $(GL_BUILD) --jobs $(NPROC) --known /dev/null \
	  --top-timeout $(GL_TIMEOUT) --tb-flist $(GL_FLIST) --tb-top $(TB_TOP) \
	  --top-tests $(GL_BUILD)/gl_tests.txt --top --extra-flags "$(GL_NETLIST)"
	$(call initval_run,$(GL_BUILD)/gl_tests.txt,$(GL_BUILD)/rtl)
	$(call initval_compare,$(GL_BUILD)/gl_tests.txt,$(GL_BUILD)/rtl,$(GL_BUILD)/test,gl-test)

# ----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# ----------------------------------------------------------------------------
# CSH_RAM_X starts the macro models with unknown contents as well.
gl-reset: gl-netlist
	@command -v iverilog >/dev/null || { echo "ERROR iverilog not found on PATH"; exit 1; }
	@mkdir -p $(GL_BUILD)
	@iverilog -g2005 -DCSH_RAM_X -I rtl/include -s csh_gl_reset_tb -o $(GL_BUILD)/reset.vvp \
	  $(GL_RESET_TB) $(GL_NETLIST) -c $(MACRO_F) \
	  $(wildcard $(GL_CELL_DIR)/*RVT*.v) $(GL_CELL_DIR)/empty.v \
	  > $(GL_BUILD)/reset_build.log 2>&1 || { \
	  grep -v "sorry: ifnone" $(GL_BUILD)/reset_build.log | tail -20; \
	  echo "ERROR gate-level reset build failed, see $(GL_BUILD)/reset_build.log"; exit 1; }
	@status=0; vvp -n $(GL_BUILD)/reset.vvp > $(GL_BUILD)/reset.log 2>&1 || status=$$?; \
	grep -E "^(ERROR|TEST|checked|reset)" $(GL_BUILD)/reset.log || true; \
	test $$status -eq 0 && grep -qx "TEST PASSED" $(GL_BUILD)/reset.log || { \
	  echo "ERROR gl-reset failed (exit $$status), see $(GL_BUILD)/reset.log"; exit 1; }
