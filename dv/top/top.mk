# Top-level tests
#
# One Verilator build of each top carries the harness, the models and every
# test; the test is chosen with +test=NAME.

TOP_TB_DIR := $(BUILD)/top-tb
TOP_TB_SOURCES := $(sort $(wildcard dv/top/*.cpp dv/top/model/*.cpp dv/top/tests/*.cpp))
TOP_TB_HEADERS := $(sort $(wildcard dv/top/*.h dv/top/model/*.h)) sw/krk_regs.h
TOP_TB_CFLAGS := -std=c++17 -I$(CURDIR)/dv/top -I$(CURDIR)/sw
TOP_TB_FLAGS := --cc --exe --assert -Wall $(VLT) --x-assign unique --x-initial unique --prefix Vdut -O2 \
  -o krk_top_tb

# Verilate only when the design or the list of harness sources changes, so
# that a harness edit recompiles the harness alone
define krk_top_tb_build
$(TOP_TB_DIR)/$(1)/sources: FORCE
	@mkdir -p $(TOP_TB_DIR)/$(1)
	@echo $(TOP_TB_SOURCES) | cmp -s - $$@ || echo $(TOP_TB_SOURCES) > $$@

$(TOP_TB_DIR)/$(1)/Vdut.mk: $(KRK_SOURCES) $(VLT) dv/top/top.mk $(TOP_TB_DIR)/$(1)/sources
	@echo "verilate $(2) for the top-level testbench"
	@$(VERILATOR) $(TOP_TB_FLAGS) -CFLAGS "$(TOP_TB_CFLAGS) $(3)" --top-module $(2) -Mdir $(TOP_TB_DIR)/$(1) \
	  -f rtl/krk_$(1).f $(TOP_TB_SOURCES) > $(TOP_TB_DIR)/$(1)/verilate.log 2>&1 || \
	  { grep -E '^%(Error|Warning)' $(TOP_TB_DIR)/$(1)/verilate.log | head -n 10; \
	    echo "FAIL top-level testbench, $(1) build (log in $(TOP_TB_DIR)/$(1)/verilate.log)"; exit 1; }

$(TOP_TB_DIR)/$(1)/krk_top_tb: $(TOP_TB_DIR)/$(1)/Vdut.mk $(TOP_TB_SOURCES) $(TOP_TB_HEADERS)
	@echo "build top-level testbench, $(1) build"
	+@$(MAKE) --no-print-directory -C $(TOP_TB_DIR)/$(1) -f Vdut.mk -j 4 krk_top_tb \
	  > $(TOP_TB_DIR)/$(1)/build.log 2>&1 || \
	  { grep -E 'error' $(TOP_TB_DIR)/$(1)/build.log | head -n 10; \
	    echo "FAIL top-level testbench, $(1) build (log in $(TOP_TB_DIR)/$(1)/build.log)"; exit 1; }
endef

$(eval $(call krk_top_tb_build,full,krk_qrs_top,))
$(eval $(call krk_top_tb_build,drive,krk_qrs_drive_top,-DKRK_DRIVE_ONLY))

top-tb: $(TOP_TB_DIR)/full/krk_top_tb $(TOP_TB_DIR)/drive/krk_top_tb

# A top-level test: make name (top_ is prepended), test, build (full or
# drive) and seed
define krk_top_test
$(call krk_cmd_test,top_$(1),$(TOP_TB_DIR)/$(3)/krk_top_tb,$(TOP_TB_DIR)/$(3)/krk_top_tb +test=$(2) \
  +seed=$(or $(SEED),$(4)) +verilator+seed+$(or $(SEED),$(4)) +verilator+rand+reset+2)
endef

$(eval $(call krk_top_test,host,host,full,11))
$(eval $(call krk_top_test,active_reset,active_reset,full,12))
$(eval $(call krk_top_test,latency,latency,full,13))
$(eval $(call krk_top_test,frame_phase,frame_phase,full,14))
$(eval $(call krk_top_test,sync,sync,full,15))
$(eval $(call krk_top_test,result_timeout,result_timeout,full,16))
$(eval $(call krk_top_test,stale_result,stale_result,full,17))
$(eval $(call krk_top_test,halts,halts,full,18))
$(eval $(call krk_top_test,barrier,barrier,full,19))
$(eval $(call krk_top_test,parity_owner,parity_owner,full,20))
$(eval $(call krk_top_test,resets,resets,full,21))
$(eval $(call krk_top_test,overlap,overlap,full,22))
$(eval $(call krk_top_test,ingress,ingress,full,23))
$(eval $(call krk_top_test,random_reset,random_reset,full,24))
$(eval $(call krk_top_test,drive_only,drive_only,drive,31))
$(eval $(call krk_top_test,host_drive,host,drive,32))
$(eval $(call krk_top_test,halts_drive,halts,drive,33))

# Load retirement, load count and booking
$(eval $(call krk_top_test,load_backward,load_backward,full,41))
$(eval $(call krk_top_test,epoch_loads,epoch_loads,full,42))
$(eval $(call krk_top_test,booking_stagger,booking_stagger,full,43))

# Robustness soak: the short form runs in make test, make soak runs the long
# one outside it
$(eval $(call krk_top_test,soak,soak,full,44))
$(eval $(call krk_top_test,soak_frozen_pair,soak_frozen_pair,full,46))

.PHONY: soak
soak: $(TOP_TB_DIR)/full/krk_top_tb
	@rm -f $(BUILD)/tests/soak_long/result
	@scripts/run-test.sh soak_long $(BUILD)/tests/soak_long $(or $(TIMEOUT_soak_long),7200) \
	  $(TOP_TB_DIR)/full/krk_top_tb +test=soak_long +seed=$(or $(SEED),45) +verilator+seed+$(or $(SEED),45) \
	  +verilator+rand+reset+2 +cycles=50000000
	@scripts/test-summary.sh $(BUILD)/tests dv/known_issues.txt soak_long
