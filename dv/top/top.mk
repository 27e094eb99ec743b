# Top-level tests
#
# One Verilator build of each top carries the harness, the models and every
# test; the test is chosen with +test=NAME.

TOP_TB_DIR := $(BUILD)/top-tb
TOP_TB_SOURCES := $(sort $(wildcard dv/top/*.cpp dv/top/model/*.cpp dv/top/tests/*.cpp))
TOP_TB_HEADERS := $(sort $(wildcard dv/top/*.h dv/top/model/*.h)) sw/krk_regs.h
TOP_TB_CFLAGS := -std=c++17 -I$(CURDIR)/dv/top -I$(CURDIR)/sw
TOP_TB_FLAGS := --cc --exe --build -j 4 --assert -Wall $(VLT) --x-assign unique --x-initial unique \
  --prefix Vdut -O2 -o krk_top_tb

$(TOP_TB_DIR)/full/krk_top_tb: $(KRK_SOURCES) $(TOP_TB_SOURCES) $(TOP_TB_HEADERS) dv/top/top.mk
	@mkdir -p $(TOP_TB_DIR)/full
	@echo "build top-level testbench, full build"
	+@$(VERILATOR) $(TOP_TB_FLAGS) -CFLAGS "$(TOP_TB_CFLAGS)" --top-module krk_qrs_top \
	  -Mdir $(TOP_TB_DIR)/full -f rtl/krk_full.f $(TOP_TB_SOURCES) > $(TOP_TB_DIR)/full/build.log 2>&1 || \
	  { grep -E '^%(Error|Warning)|error:' $(TOP_TB_DIR)/full/build.log | head -n 10; \
	    echo "FAIL top-level testbench build (log in $(TOP_TB_DIR)/full/build.log)"; exit 1; }

$(TOP_TB_DIR)/drive/krk_top_tb: $(KRK_SOURCES) $(TOP_TB_SOURCES) $(TOP_TB_HEADERS) dv/top/top.mk
	@mkdir -p $(TOP_TB_DIR)/drive
	@echo "build top-level testbench, drive-only build"
	+@$(VERILATOR) $(TOP_TB_FLAGS) -CFLAGS "$(TOP_TB_CFLAGS) -DKRK_DRIVE_ONLY" --top-module krk_qrs_drive_top \
	  -Mdir $(TOP_TB_DIR)/drive -f rtl/krk_drive.f $(TOP_TB_SOURCES) > $(TOP_TB_DIR)/drive/build.log 2>&1 || \
	  { grep -E '^%(Error|Warning)|error:' $(TOP_TB_DIR)/drive/build.log | head -n 10; \
	    echo "FAIL top-level testbench build (log in $(TOP_TB_DIR)/drive/build.log)"; exit 1; }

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
$(eval $(call krk_top_test,drive_only,drive_only,drive,31))
$(eval $(call krk_top_test,host_drive,host,drive,32))
$(eval $(call krk_top_test,halts_drive,halts,drive,33))
