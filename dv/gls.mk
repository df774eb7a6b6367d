# NETLIST SIMULATION
# Each variant is synthesized for this at reduced sizes by synth-gls-<variant>,
# through the flow of make synth, because Verilator did not finish a build of
# the full netlist. The netlists are not rebuilt by make gls, and a missing
# netlist fails its variant.
GLS_DIR := $(BUILD)/gls
GLS_RESULTS := $(GLS_DIR)/results.txt
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v)) $(GLS_CELL_DIR)/empty.v
GLS_MACROS := dv/gls/fakeregfile_32x46.v dv/gls/fakeregfile_64x64.v dv/gls/fakeregfile_128x64.v

# Verilator inlines the PDK's cell models at a cost that grows with the
# square of the instances of each cell, and did not finish in an hour, so
# its build takes the netlist with every cell replaced by the function of
# its Liberty entry, written out by Yosys. Icarus keeps the PDK's models,
# which carry X.
GLS_LIBS = $(sort $(wildcard $(ASAP7_LIB)/asap7sc7p5t_*_RVT_TT_nldm_*.lib.gz)) \
	$(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib

# Queue depth and port sizes of the netlists, as top-level parameters. The
# 256-bit datapath, the ports, channels and clocks are those of the product.
GLS_SIZES ?= DEPTH=16 MAX_READS=16 ROB_BANK_SLOTS=16 CMD_FIFO_DEPTH=4 DATA_FIFO_DEPTH=2 \
	READ_FIFO_DEPTH=4
GLS_NETLIST_p4 ?= $(SYN_DIR)/results/asap7/fy_lpddrc_p4_gls/base/1_2_yosys.v
GLS_NETLIST_p3rt ?= $(SYN_DIR)/results/asap7/fy_lpddrc_p3rt_gls/base/1_2_yosys.v
IVERILOG ?= iverilog
VVP ?= vvp

# Top-level tests as name:seed, run on each variant
GLS_TESTS ?= smoke:1 random:1
GLS_JOBS ?= $(JOBS)
GLS_TIMEOUT ?= 7200

# Reset bench window in cclk cycles
GLS_SETTLE_CYCLES ?= 16
GLS_CHECK_CYCLES ?= 100

# The generated C++ is compiled without optimization, which takes minutes
# where -Os takes hours.
GLS_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ps/100fs \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -fno-dfg \
	--build-jobs $(GLS_JOBS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
	+incdir+dv/tb +incdir+rtl/common --top-module tb_top -DFY_GLS

GLS_STEPS = $(foreach t,$(GLS_TESTS),gls-$(1)-$(subst :,-,$(t))) gls-x-$(1)
GLS_RTL_STEPS = $(foreach t,$(GLS_TESTS),gls-rtl-$(1)-$(subst :,-,$(t)))

.PHONY: gls $(addprefix gls-,$(VARIANTS)) $(addprefix gls-build-,$(VARIANTS)) \
	$(addprefix gls-x-,$(VARIANTS)) $(foreach v,$(VARIANTS),$(call GLS_STEPS,$(v))) \
	$(addprefix synth-gls-,$(VARIANTS)) gls-rtl $(addprefix gls-rtl-build-,$(VARIANTS)) \
	$(foreach v,$(VARIANTS),$(call GLS_RTL_STEPS,$(v)))

# SYNTHESIS AT REDUCED SIZES
# Same flow and checks as make synth, under a build name of its own, so the
# full-size results stay.
$(addprefix synth-gls-,$(VARIANTS)): synth-gls-%:
	$(call syn_run,fy_lpddrc_$*,$(GLS_SIZES),fy_lpddrc_$*_gls)

# RTL AT REDUCED SIZES
# The top-level bench on the RTL at GLS_SIZES, which must pass the tests of
# make gls before a netlist at these sizes means anything.
gls-rtl: $(foreach v,$(VARIANTS),$(call GLS_RTL_STEPS,$(v)))

define gls_rtl_build_rule
$(GLS_DIR)/rtl_$(1)/Vtb_top: $(TB_DEPS)
	@mkdir -p $(GLS_DIR)/rtl_$(1)
	$(TB_BUILD_LIMIT) $(VERILATOR) $(TB_VERILATOR_FLAGS) $(if $(filter p3rt,$(1)),-DFY_P3RT) -DFY_TB_SIZES \
	  $(addprefix -G,$(GLS_SIZES)) -Mdir $(GLS_DIR)/rtl_$(1) -f rtl/fy_lpddrc_$(1).f $(TB_SOURCES) \
	  > $(GLS_DIR)/rtl_$(1)/build.log 2>&1 || { tail -n 40 $(GLS_DIR)/rtl_$(1)/build.log; exit 1; }
	@echo "$(GLS_SIZES)" > $(GLS_DIR)/rtl_$(1)/sizes.txt

gls-rtl-build-$(1): $(GLS_DIR)/rtl_$(1)/Vtb_top
endef
$(foreach v,$(VARIANTS),$(eval $(call gls_rtl_build_rule,$(v))))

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
$(GLS_DIR)/$(1)/netlist.v: $(GLS_NETLIST_$(1)) $(GLS_MACROS)
	@mkdir -p $(GLS_DIR)/$(1)
	$(YOSYS) -q -l $(GLS_DIR)/$(1)/cells.log -p '$(foreach lib,$(GLS_LIBS),read_liberty -ignore_miss_func $(lib);) \
	  read_verilog -lib $(GLS_MACROS); read_verilog $(GLS_NETLIST_$(1)); \
	  hierarchy -check -top fy_lpddrc_$(1); flatten; opt_clean -purge; write_verilog -noattr $$@'

$(GLS_DIR)/$(1)/Vtb_top: $(GLS_DIR)/$(1)/netlist.v $(GLS_MACROS) $(TB_SOURCES) $(wildcard dv/tb/*.svh)
	@mkdir -p $(GLS_DIR)/$(1)
	/usr/bin/time -f '%e s, %M KB' -o $(GLS_DIR)/$(1)/build.time \
	  $(VERILATOR) $(GLS_VERILATOR_FLAGS) $(if $(filter p3rt,$(1)),-DFY_P3RT) -DFY_TB_SIZES \
	  $(addprefix -G,$(filter DEPTH=% MAX_READS=%,$(GLS_SIZES))) -Mdir $(GLS_DIR)/$(1) \
	  rtl/common/fy_pkg.sv $(GLS_DIR)/$(1)/netlist.v $(GLS_MACROS) $(TB_SOURCES) \
	  > $(GLS_DIR)/$(1)/build.log 2>&1 || { tail -n 40 $(GLS_DIR)/$(1)/build.log; exit 1; }
	@awk '{ printf "time %s s, peak process %.1f GB\n", $$$$1, $$$$3 / 1048576 }' \
	  $(GLS_DIR)/$(1)/build.time > $(GLS_DIR)/$(1)/build.stats
	@cat $(GLS_DIR)/$(1)/build.stats

$(GLS_NETLIST_$(1)):
	@echo "missing netlist $$@, run make synth-gls-$(1) first"
	@exit 1
endef
$(foreach v,$(VARIANTS),$(eval $(call gls_build_rule,$(v))))

$(addprefix gls-build-,$(VARIANTS)): gls-build-%: $(GLS_DIR)/%/Vtb_top

# TOP-LEVEL TESTS
# A run passes only when it exits clean and prints its PASS line, as in
# make top-tests. $(1) is the target prefix, $(2) the bench folder, $(3) the
# label of the result and $(4) the test as name:seed.
define gls_test_rule
$(1)-$(subst :,-,$(4)): $(GLS_DIR)/$(2)/Vtb_top
	@mkdir -p $(GLS_DIR)/logs
	@log=$(GLS_DIR)/logs/$(2)_$(subst :,_,$(4)).log; start=$$$$(date +%s); \
	timeout $(GLS_TIMEOUT) $(GLS_DIR)/$(2)/Vtb_top +test=$(word 1,$(subst :, ,$(4))) \
	  +seed=$(word 2,$(subst :, ,$(4))) > $$$$log 2>&1; code=$$$$?; \
	line=$$$$(grep -E '^(PASS|FAIL) top-' $$$$log | tail -n 1); \
	echo "run time $$$$(( $$$$(date +%s) - start )) s"; \
	if [ $$$$code -eq 0 ] && echo "$$$$line" | grep -q '^PASS'; then \
	  echo "$$$$line ($(3))"; \
	else \
	  if [ -n "$$$$line" ]; then echo "$$$$line ($(3))"; \
	  else echo "FAIL top-$(4) ($(3)): exit $$$$code, $$$$(grep -m1 -E '%Error|FY_ERROR|Assertion' $$$$log)"; fi; \
	  exit 1; \
	fi
endef
$(foreach v,$(VARIANTS),$(foreach t,$(GLS_TESTS),\
	$(eval $(call gls_test_rule,gls-$(v),$(v),$(v) netlist,$(t)))))
$(foreach v,$(VARIANTS),$(foreach t,$(GLS_TESTS),\
	$(eval $(call gls_test_rule,gls-rtl-$(v),rtl_$(v),$(v) RTL at GLS_SIZES,$(t)))))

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
