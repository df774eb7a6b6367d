# NETLIST SIMULATION
# The netlists are not rebuilt here, because synthesis takes most of an hour
# per variant. A missing netlist fails its variant.
GLS_DIR := $(BUILD)/gls
GLS_RESULTS := $(GLS_DIR)/results.txt
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v)) $(GLS_CELL_DIR)/empty.v
GLS_MACROS := dv/gls/fakeregfile_32x46.v dv/gls/fakeregfile_64x64.v dv/gls/fakeregfile_128x64.v
GLS_NETLIST_p4 ?= $(SYN_DIR)/results/asap7/fy_lpddrc_p4/base/1_2_yosys.v
GLS_NETLIST_p3rt ?= $(SYN_DIR)/results/asap7/fy_lpddrc_p3rt/base/1_2_yosys.v
IVERILOG ?= iverilog
VVP ?= vvp

# Top-level tests as name:seed, run on each variant
GLS_TESTS ?= smoke:1 random:1
GLS_JOBS ?= 4
GLS_TIMEOUT ?= 7200

# Reset bench window in cclk cycles
GLS_SETTLE_CYCLES ?= 16
GLS_CHECK_CYCLES ?= 100

GLS_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ps/100fs \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-SPECIFYIGN -Wno-lint -Wno-style -fno-dfg \
	--build-jobs $(GLS_JOBS) +incdir+dv/tb +incdir+rtl/common --top-module tb_top -DFY_GLS

GLS_STEPS = $(foreach t,$(GLS_TESTS),gls-$(1)-$(subst :,-,$(t))) gls-x-$(1)

.PHONY: gls $(addprefix gls-,$(VARIANTS)) $(addprefix gls-build-,$(VARIANTS)) \
	$(addprefix gls-x-,$(VARIANTS)) $(foreach v,$(VARIANTS),$(call GLS_STEPS,$(v)))

# Every step of both variants runs, and the target fails at the end if any
# step failed.
gls:
	@mkdir -p $(GLS_DIR)
	@rm -f $(GLS_RESULTS)
	@for step in $(foreach v,$(VARIANTS),$(call GLS_STEPS,$(v))); do \
	  if $(MAKE) --no-print-directory $$step > $(GLS_DIR)/$$step.log 2>&1; then \
	    echo "PASS $$step" | tee -a $(GLS_RESULTS); \
	  else \
	    echo "FAIL $$step" | tee -a $(GLS_RESULTS); \
	    tail -n 20 $(GLS_DIR)/$$step.log; \
	  fi; \
	done
	@for v in $(VARIANTS); do \
	  test -f $(GLS_DIR)/$$v/build.stats && sed "s/^/$$v Verilator build, /" $(GLS_DIR)/$$v/build.stats; \
	done; true
	@! grep -q '^FAIL' $(GLS_RESULTS)

$(addprefix gls-,$(VARIANTS)): gls-%:
	@set -e; for step in $(call GLS_STEPS,$*); do $(MAKE) --no-print-directory $$step; done

# VERILATOR BUILD
# Build time and the peak resident size of the largest process go to
# build.stats. The C++ compile runs GLS_JOBS processes, so the machine's peak
# is higher.
define gls_build_rule
$(GLS_DIR)/$(1)/Vtb_top: $(GLS_NETLIST_$(1)) $(GLS_MACROS) $(TB_SOURCES) $(wildcard dv/tb/*.svh)
	@mkdir -p $(GLS_DIR)/$(1)
	/usr/bin/time -f '%e s, %M KB' -o $(GLS_DIR)/$(1)/build.time \
	  $(VERILATOR) $(GLS_VERILATOR_FLAGS) $(if $(filter p3rt,$(1)),-DFY_P3RT) -Mdir $(GLS_DIR)/$(1) \
	  rtl/common/fy_pkg.sv $(GLS_NETLIST_$(1)) $(GLS_CELLS) $(GLS_MACROS) $(TB_SOURCES) \
	  > $(GLS_DIR)/$(1)/build.log 2>&1 || { tail -n 40 $(GLS_DIR)/$(1)/build.log; exit 1; }
	@awk '{ printf "time %s s, peak process %.1f GB\n", $$$$1, $$$$3 / 1048576 }' \
	  $(GLS_DIR)/$(1)/build.time > $(GLS_DIR)/$(1)/build.stats
	@cat $(GLS_DIR)/$(1)/build.stats

$(GLS_NETLIST_$(1)):
	@echo "missing netlist $$@, run make synth-$(1) first"
	@exit 1
endef
$(foreach v,$(VARIANTS),$(eval $(call gls_build_rule,$(v))))

$(addprefix gls-build-,$(VARIANTS)): gls-build-%: $(GLS_DIR)/%/Vtb_top

# TOP-LEVEL TESTS
# A run passes only when it exits clean and prints its PASS line, as in
# make top-tests.
define gls_test_rule
gls-$(1)-$(subst :,-,$(2)): $(GLS_DIR)/$(1)/Vtb_top
	@mkdir -p $(GLS_DIR)/logs
	@log=$(GLS_DIR)/logs/$(1)_$(subst :,_,$(2)).log; start=$$$$(date +%s); \
	timeout $(GLS_TIMEOUT) $(GLS_DIR)/$(1)/Vtb_top +test=$(word 1,$(subst :, ,$(2))) \
	  +seed=$(word 2,$(subst :, ,$(2))) > $$$$log 2>&1; code=$$$$?; \
	line=$$$$(grep -E '^(PASS|FAIL) top-' $$$$log | tail -n 1); \
	echo "run time $$$$(( $$$$(date +%s) - start )) s"; \
	if [ $$$$code -eq 0 ] && echo "$$$$line" | grep -q '^PASS'; then \
	  echo "$$$$line ($(1) netlist)"; \
	else \
	  if [ -n "$$$$line" ]; then echo "$$$$line ($(1) netlist)"; \
	  else echo "FAIL top-$(2) ($(1) netlist): exit $$$$code, $$$$(grep -m1 -E '%Error|FY_ERROR|Assertion' $$$$log)"; fi; \
	  exit 1; \
	fi
endef
$(foreach v,$(VARIANTS),$(foreach t,$(GLS_TESTS),$(eval $(call gls_test_rule,$(v),$(t)))))

# ICARUS RESET BENCH
# The run with +no_reset keeps the resets released, so it must fail with
# unknown values. It shows that the check sees X on these outputs.
define gls_x_rule
$(GLS_DIR)/$(1)/x.vvp: $(GLS_NETLIST_$(1)) $(GLS_MACROS) dv/gls/tb_gls_x.sv rtl/common/fy_pkg.sv
	@mkdir -p $(GLS_DIR)/$(1)
	$(IVERILOG) -g2012 $(if $(filter p3rt,$(1)),-DFY_P3RT) -s tb_gls_x -o $$@ \
	  rtl/common/fy_pkg.sv dv/gls/tb_gls_x.sv $(GLS_MACROS) $(GLS_CELLS) $(GLS_NETLIST_$(1)) \
	  > $(GLS_DIR)/$(1)/x_build.log 2>&1 || { tail -n 40 $(GLS_DIR)/$(1)/x_build.log; exit 1; }

gls-x-$(1): $(GLS_DIR)/$(1)/x.vvp
	@mkdir -p $(GLS_DIR)/logs
	@log=$(GLS_DIR)/logs/$(1)_x_no_reset.log; \
	$(VVP) -n $(GLS_DIR)/$(1)/x.vvp +settle_cycles=$(GLS_SETTLE_CYCLES) +check_cycles=8 +no_reset \
	  > $$$$log 2>&1; \
	if grep -q '^FAIL gls-x-$(1): [1-9][0-9]* unknown values' $$$$log; then \
	  echo "no-reset run flagged unknown outputs: $$$$(grep -m1 '^unknown at' $$$$log)"; \
	else \
	  tail -n 5 $$$$log; echo "FAIL gls-x-$(1): the no-reset run was not flagged"; exit 1; \
	fi
	@log=$(GLS_DIR)/logs/$(1)_x.log; start=$$$$(date +%s); \
	$(VVP) -n $(GLS_DIR)/$(1)/x.vvp +settle_cycles=$(GLS_SETTLE_CYCLES) \
	  +check_cycles=$(GLS_CHECK_CYCLES) > $$$$log 2>&1; \
	echo "run time $$$$(( $$$$(date +%s) - start )) s"; \
	grep -E '^(unknown at|CTRL write|PHY requests)' $$$$log | head -n 20; \
	grep -E '^(PASS|FAIL) gls-x-' $$$$log || echo "FAIL gls-x-$(1): no result line"; \
	grep -q '^PASS gls-x-$(1):' $$$$log
endef
$(foreach v,$(VARIANTS),$(eval $(call gls_x_rule,$(v))))
