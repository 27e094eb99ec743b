# Top-level tests
#
# Each top is verilated once into its own model library (prefixes Vkrk_full
# and Vkrk_drive). The harness, the models and every test are compiled once
# and linked three times: the full chip (krk_top_full), the drive-only chip
# (krk_top_drive) and both chips joined by the link (krk_top_two). The test
# is chosen with +test=NAME.
#
# KRK_QUBITS selects the size, and the same value goes to Verilator and to
# the C++ compile, because the reference model and the harness take their
# sizes from it. The reduced size (4 qubits) has a full chip, a drive-only
# chip, harness objects and runners of its own under $(BUILD)/top-tb-reduced,
# and the 24-qubit size has all three executables under $(BUILD)/top-tb-24.
# Only the tests registered at a size use its folder.

TOP_TB_QUBITS := 16
TOP_TB_DIR := $(BUILD)/top-tb
TOP_TB_OBJ := $(TOP_TB_DIR)/obj
TOP_REDUCED_QUBITS := 4
TOP_REDUCED_DIR := $(BUILD)/top-tb-reduced
TOP_REDUCED_OBJ := $(TOP_REDUCED_DIR)/obj
TOP_Q24_QUBITS := 24
TOP_Q24_DIR := $(BUILD)/top-tb-24
TOP_Q24_OBJ := $(TOP_Q24_DIR)/obj
TOP_TB_RUNNERS := dv/top/main.cpp dv/top/dut_full.cpp dv/top/dut_drive.cpp dv/top/regs_header.cpp
TOP_TB_SOURCES := $(filter-out $(TOP_TB_RUNNERS), \
  $(sort $(wildcard dv/top/*.cpp dv/top/model/*.cpp dv/top/tests/*.cpp)))
TOP_TB_OBJECTS := $(patsubst dv/top/%.cpp,$(TOP_TB_OBJ)/%.o,$(TOP_TB_SOURCES))
TOP_REDUCED_OBJECTS := $(patsubst dv/top/%.cpp,$(TOP_REDUCED_OBJ)/%.o,$(TOP_TB_SOURCES))
TOP_Q24_OBJECTS := $(patsubst dv/top/%.cpp,$(TOP_Q24_OBJ)/%.o,$(TOP_TB_SOURCES))

# Registered tests, one source:name entry each. The bracket is a variable,
# because a bare one would end the call.
top_tb_bracket := (
TOP_TB_REGISTRY := $(shell grep -oE '^KRK_(TWO_CHIP_)?TEST[$(top_tb_bracket)][a-z0-9_]+' $(TOP_TB_SOURCES) | \
  sed -E 's/:KRK_(TWO_CHIP_)?TEST[$(top_tb_bracket)]/:/')

# Sources linked at every size: those that register no test, and those with a
# header of their own, whose functions other tests call
TOP_TB_SUPPORT := $(sort $(filter-out $(foreach entry,$(TOP_TB_REGISTRY),$(firstword $(subst :, ,$(entry)))), \
  $(TOP_TB_SOURCES)) $(foreach source,$(TOP_TB_SOURCES),$(if $(wildcard $(source:.cpp=.h)),$(source))))
TOP_REDUCED_SUPPORT_OBJECTS := $(patsubst dv/top/%.cpp,$(TOP_REDUCED_OBJ)/%.o,$(TOP_TB_SUPPORT))
TOP_Q24_SUPPORT_OBJECTS := $(patsubst dv/top/%.cpp,$(TOP_Q24_OBJ)/%.o,$(TOP_TB_SUPPORT))

# Object of the source that registers a test: test, object folder
krk_top_test_object = $(patsubst dv/top/%.cpp,$(2)/%.o,$(patsubst %:$(1),%,$(filter %:$(1),$(TOP_TB_REGISTRY))))

# Link a test's object into an executable and compile it in the first pass:
# test, object folder, executable
define krk_top_test_link
$(3): $(call krk_top_test_object,$(1),$(2))
KRK_TEST_PREPARE += $(call krk_top_test_object,$(1),$(2))
endef

TOP_TB_VFLAGS := --cc --assert -Wall $(VLT) --x-assign unique --x-initial unique -O2 \
  --output-split 20000 --output-split-cfuncs 2000 $(KRK_COVERAGE_FLAGS)

# The generated code is compiled with the model's own makefile. Its hot
# evaluation files get OPT_FAST and the large cold constructor and
# initialization files get OPT_SLOW.
TOP_TB_OPT_FAST ?= -Os
TOP_TB_OPT_SLOW ?= -O0
TOP_TB_CXXFLAGS := -std=c++17 -O1 -MMD -MP -Idv/top -Isw -I$(VERILATOR_ROOT_DIR)/include \
  -I$(VERILATOR_ROOT_DIR)/include/vltstd -DVERILATOR=1 -DVM_COVERAGE=1 -DVM_SC=0 -DVM_TIMING=0 \
  -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 -DVM_TRACE_SAIF=0 -DVM_VPI=0 -faligned-new \
  -Wno-unused-parameter
krk_top_size_flags = -DKRK_QUBITS=$(1)
TOP_TB_RUNTIME := $(TOP_TB_DIR)/full/verilated.o $(TOP_TB_DIR)/full/verilated_threads.o \
  $(TOP_TB_DIR)/full/verilated_cov.o
TOP_TB_LDLIBS := -pthread -latomic

# Verilate one top and build its model library: build, top module, folder,
# qubits
define krk_top_model
$(3)/$(1)/Vkrk_$(1).mk: $(KRK_SOURCES) $(VLT) dv/top/top.mk dv/coverage.mk dv/coverage.vlt $(KRK_COVER_POINTS_$(1))
	@mkdir -p $(3)/$(1)
	@echo "verilate $(2) at $(4) qubits for the top-level testbench"
	@$(VERILATOR) $(TOP_TB_VFLAGS) +define+KRK_QUBITS=$(4) --prefix Vkrk_$(1) --top-module $(2) -Mdir $(3)/$(1) \
	  -f rtl/krk_$(1).f $(KRK_COVER_POINTS_$(1)) > $(3)/$(1)/verilate.log 2>&1 || \
	  { grep -E '^%(Error|Warning)' $(3)/$(1)/verilate.log | head -n 10; \
	    echo "FAIL top-level testbench, $(1) build at $(4) qubits (log in $(3)/$(1)/verilate.log)"; exit 1; }

$(3)/$(1)/Vkrk_$(1)__ALL.a: $(3)/$(1)/Vkrk_$(1).mk
	@echo "compile the $(1) model at $(4) qubits"
	+@$(call krk_model_make,$(3)/$(1),Vkrk_$(1)) OPT_FAST="$(TOP_TB_OPT_FAST)" \
	  OPT_SLOW="$(TOP_TB_OPT_SLOW)" OPT_GLOBAL="$(KRK_RUNTIME_OPT)" OBJCACHE="$(OBJCACHE)" Vkrk_$(1)__ALL.a $(if $(filter full,$(1)),verilated.o verilated_threads.o verilated_cov.o) \
	  > $(3)/$(1)/build.log 2>&1 || \
	  { grep -E 'error' $(3)/$(1)/build.log | head -n 10; \
	    echo "FAIL top-level testbench, $(1) model at $(4) qubits (log in $(3)/$(1)/build.log)"; exit 1; }

$(3)/obj/dut_$(1).o: dv/top/dut_$(1).cpp $(3)/$(1)/Vkrk_$(1).mk
	@mkdir -p $$(@D)
	@$(OBJCACHE) $(CXX) $(TOP_TB_CXXFLAGS) $(call krk_top_size_flags,$(4)) -I$(3)/$(1) -c -o $$@ $$<

KRK_TEST_PREPARE += $(3)/$(1)/Vkrk_$(1).mk
KRK_TEST_FIRST += $(3)/$(1)/Vkrk_$(1)__ALL.a
endef

# Start the two full chips ahead of the rest, because their model compiles
# are the longest and most tests wait for them
$(eval $(call krk_top_model,full,krk_qrs_top,$(TOP_TB_DIR),$(TOP_TB_QUBITS)))
$(eval $(call krk_top_model,full,krk_qrs_top,$(TOP_Q24_DIR),$(TOP_Q24_QUBITS)))
$(eval $(call krk_top_model,drive,krk_qrs_drive_top,$(TOP_TB_DIR),$(TOP_TB_QUBITS)))
$(eval $(call krk_top_model,drive,krk_qrs_drive_top,$(TOP_Q24_DIR),$(TOP_Q24_QUBITS)))
$(eval $(call krk_top_model,full,krk_qrs_top,$(TOP_REDUCED_DIR),$(TOP_REDUCED_QUBITS)))
$(eval $(call krk_top_model,drive,krk_qrs_drive_top,$(TOP_REDUCED_DIR),$(TOP_REDUCED_QUBITS)))

$(TOP_TB_RUNTIME): $(TOP_TB_DIR)/full/Vkrk_full__ALL.a

$(TOP_TB_OBJ)/%.o: dv/top/%.cpp
	@mkdir -p $(@D)
	@echo "compile $<"
	@$(OBJCACHE) $(CXX) $(TOP_TB_CXXFLAGS) $(call krk_top_size_flags,$(TOP_TB_QUBITS)) -c -o $@ $<

$(TOP_REDUCED_OBJ)/%.o: dv/top/%.cpp
	@mkdir -p $(@D)
	@echo "compile $< at $(TOP_REDUCED_QUBITS) qubits"
	@$(OBJCACHE) $(CXX) $(TOP_TB_CXXFLAGS) $(call krk_top_size_flags,$(TOP_REDUCED_QUBITS)) -c -o $@ $<

$(TOP_Q24_OBJ)/%.o: dv/top/%.cpp
	@mkdir -p $(@D)
	@echo "compile $< at $(TOP_Q24_QUBITS) qubits"
	@$(OBJCACHE) $(CXX) $(TOP_TB_CXXFLAGS) $(call krk_top_size_flags,$(TOP_Q24_QUBITS)) -c -o $@ $<

# One runner per executable: name, bench number, object folder, qubits
define krk_top_runner
$(3)/main_$(1).o: dv/top/main.cpp
	@mkdir -p $$(@D)
	@$(OBJCACHE) $(CXX) $(TOP_TB_CXXFLAGS) $(call krk_top_size_flags,$(4)) -DKRK_BENCH=$(2) -c -o $$@ $$<
endef

$(eval $(call krk_top_runner,full,0,$(TOP_TB_OBJ),$(TOP_TB_QUBITS)))
$(eval $(call krk_top_runner,drive,1,$(TOP_TB_OBJ),$(TOP_TB_QUBITS)))
$(eval $(call krk_top_runner,two,2,$(TOP_TB_OBJ),$(TOP_TB_QUBITS)))

KRK_TEST_PREPARE += $(TOP_TB_OBJECTS) $(TOP_TB_OBJ)/main_full.o $(TOP_TB_OBJ)/main_drive.o \
  $(TOP_TB_OBJ)/main_two.o

-include $(TOP_TB_OBJECTS:.o=.d) $(TOP_TB_OBJ)/main_full.d $(TOP_TB_OBJ)/main_drive.d $(TOP_TB_OBJ)/main_two.d \
  $(TOP_TB_OBJ)/dut_full.d $(TOP_TB_OBJ)/dut_drive.d $(TOP_TB_OBJ)/regs_header.d

# Runners of the reduced size, one chip each
$(eval $(call krk_top_runner,full,0,$(TOP_REDUCED_OBJ),$(TOP_REDUCED_QUBITS)))
$(eval $(call krk_top_runner,drive,1,$(TOP_REDUCED_OBJ),$(TOP_REDUCED_QUBITS)))

TOP_REDUCED_RUNTIME := $(TOP_TB_RUNTIME:$(TOP_TB_DIR)/%=$(TOP_REDUCED_DIR)/%)
$(TOP_REDUCED_RUNTIME): $(TOP_REDUCED_DIR)/full/Vkrk_full__ALL.a

$(TOP_REDUCED_DIR)/krk_top_full: $(TOP_REDUCED_OBJ)/main_full.o $(TOP_REDUCED_SUPPORT_OBJECTS) $(TOP_REDUCED_OBJ)/dut_full.o \
    $(TOP_REDUCED_DIR)/full/Vkrk_full__ALL.a $(TOP_REDUCED_RUNTIME)
	@echo "link $(@F) at $(TOP_REDUCED_QUBITS) qubits"
	@$(CXX) -o $@ $(filter %.o,$^) $(filter %.a,$^) $(TOP_TB_LDLIBS)

$(TOP_REDUCED_DIR)/krk_top_drive: $(TOP_REDUCED_OBJ)/main_drive.o $(TOP_REDUCED_SUPPORT_OBJECTS) $(TOP_REDUCED_OBJ)/dut_drive.o \
    $(TOP_REDUCED_DIR)/drive/Vkrk_drive__ALL.a $(TOP_REDUCED_RUNTIME)
	@echo "link $(@F) at $(TOP_REDUCED_QUBITS) qubits"
	@$(CXX) -o $@ $(filter %.o,$^) $(filter %.a,$^) $(TOP_TB_LDLIBS)

KRK_TEST_PREPARE += $(TOP_REDUCED_SUPPORT_OBJECTS) $(TOP_REDUCED_OBJ)/main_full.o $(TOP_REDUCED_OBJ)/main_drive.o

-include $(TOP_REDUCED_OBJECTS:.o=.d) $(TOP_REDUCED_OBJ)/main_full.d $(TOP_REDUCED_OBJ)/dut_full.d \
  $(TOP_REDUCED_OBJ)/main_drive.d $(TOP_REDUCED_OBJ)/dut_drive.d

# Runners and executables of the 24-qubit size, with the two-chip pair
$(eval $(call krk_top_runner,full,0,$(TOP_Q24_OBJ),$(TOP_Q24_QUBITS)))
$(eval $(call krk_top_runner,drive,1,$(TOP_Q24_OBJ),$(TOP_Q24_QUBITS)))
$(eval $(call krk_top_runner,two,2,$(TOP_Q24_OBJ),$(TOP_Q24_QUBITS)))

TOP_Q24_RUNTIME := $(TOP_TB_RUNTIME:$(TOP_TB_DIR)/%=$(TOP_Q24_DIR)/%)
$(TOP_Q24_RUNTIME): $(TOP_Q24_DIR)/full/Vkrk_full__ALL.a
TOP_Q24_FULL_INPUTS := $(TOP_Q24_OBJ)/dut_full.o $(TOP_Q24_DIR)/full/Vkrk_full__ALL.a
TOP_Q24_DRIVE_INPUTS := $(TOP_Q24_OBJ)/dut_drive.o $(TOP_Q24_DIR)/drive/Vkrk_drive__ALL.a

$(TOP_Q24_DIR)/krk_top_full: $(TOP_Q24_OBJ)/main_full.o $(TOP_Q24_SUPPORT_OBJECTS) $(TOP_Q24_FULL_INPUTS) $(TOP_Q24_RUNTIME)
	@echo "link $(@F) at $(TOP_Q24_QUBITS) qubits"
	@$(CXX) -o $@ $(filter %.o,$^) $(filter %.a,$^) $(TOP_TB_LDLIBS)

$(TOP_Q24_DIR)/krk_top_drive: $(TOP_Q24_OBJ)/main_drive.o $(TOP_Q24_SUPPORT_OBJECTS) $(TOP_Q24_DRIVE_INPUTS) $(TOP_Q24_RUNTIME)
	@echo "link $(@F) at $(TOP_Q24_QUBITS) qubits"
	@$(CXX) -o $@ $(filter %.o,$^) $(filter %.a,$^) $(TOP_TB_LDLIBS)

$(TOP_Q24_DIR)/krk_top_two: $(TOP_Q24_OBJ)/main_two.o $(TOP_Q24_SUPPORT_OBJECTS) $(TOP_Q24_FULL_INPUTS) $(TOP_Q24_DRIVE_INPUTS) \
    $(TOP_Q24_RUNTIME)
	@echo "link $(@F) at $(TOP_Q24_QUBITS) qubits"
	@$(CXX) -o $@ $(filter %.o,$^) $(filter %.a,$^) $(TOP_TB_LDLIBS)

KRK_TEST_PREPARE += $(TOP_Q24_SUPPORT_OBJECTS) $(TOP_Q24_OBJ)/main_full.o $(TOP_Q24_OBJ)/main_drive.o $(TOP_Q24_OBJ)/main_two.o

-include $(TOP_Q24_OBJECTS:.o=.d) $(TOP_Q24_OBJ)/main_full.d $(TOP_Q24_OBJ)/main_drive.d $(TOP_Q24_OBJ)/main_two.d \
  $(TOP_Q24_OBJ)/dut_full.d $(TOP_Q24_OBJ)/dut_drive.d

# The C++ of the 24-qubit size alone, which builds without a verilated model
top-tb-24-objects: $(TOP_Q24_OBJECTS) $(TOP_Q24_OBJ)/main_full.o $(TOP_Q24_OBJ)/main_drive.o $(TOP_Q24_OBJ)/main_two.o

TOP_TB_FULL_INPUTS := $(TOP_TB_OBJ)/dut_full.o $(TOP_TB_DIR)/full/Vkrk_full__ALL.a
TOP_TB_DRIVE_INPUTS := $(TOP_TB_OBJ)/dut_drive.o $(TOP_TB_DIR)/drive/Vkrk_drive__ALL.a

$(TOP_TB_DIR)/krk_top_full: $(TOP_TB_OBJ)/main_full.o $(TOP_TB_OBJECTS) $(TOP_TB_FULL_INPUTS) $(TOP_TB_RUNTIME)
	@echo "link $(@F)"
	@$(CXX) -o $@ $(filter %.o,$^) $(filter %.a,$^) $(TOP_TB_LDLIBS)

$(TOP_TB_DIR)/krk_top_drive: $(TOP_TB_OBJ)/main_drive.o $(TOP_TB_OBJECTS) $(TOP_TB_DRIVE_INPUTS) $(TOP_TB_RUNTIME)
	@echo "link $(@F)"
	@$(CXX) -o $@ $(filter %.o,$^) $(filter %.a,$^) $(TOP_TB_LDLIBS)

$(TOP_TB_DIR)/krk_top_two: $(TOP_TB_OBJ)/main_two.o $(TOP_TB_OBJECTS) $(TOP_TB_FULL_INPUTS) $(TOP_TB_DRIVE_INPUTS) \
    $(TOP_TB_RUNTIME)
	@echo "link $(@F)"
	@$(CXX) -o $@ $(filter %.o,$^) $(filter %.a,$^) $(TOP_TB_LDLIBS)

# The models first, because their verilation is the longest path
top-tb: $(TOP_TB_DIR)/full/Vkrk_full__ALL.a $(TOP_TB_DIR)/drive/Vkrk_drive__ALL.a $(TOP_TB_DIR)/krk_top_full \
  $(TOP_TB_DIR)/krk_top_drive $(TOP_TB_DIR)/krk_top_two

# The register header: a C compile, and its constants and record fields
# against the testbench, which needs no verilated model
$(TOP_TB_DIR)/regs_header: $(TOP_TB_OBJ)/regs_header.o $(TOP_TB_OBJ)/records.o
	@echo "link $(@F)"
	@$(CXX) -o $@ $^

KRK_NO_RTL_TESTS += regs_header
$(eval $(call krk_cmd_test,regs_header,$(TOP_TB_DIR)/regs_header sw/krk_regs.h,bash -c \
  '$(CC) -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -x c sw/krk_regs.h && \
  echo "C compile of sw/krk_regs.h passed" && exec $(TOP_TB_DIR)/regs_header'))

# The register header at 24 qubits
$(TOP_Q24_DIR)/regs_header: $(TOP_Q24_OBJ)/regs_header.o $(TOP_Q24_OBJ)/records.o
	@echo "link $(@F) at $(TOP_Q24_QUBITS) qubits"
	@$(CXX) -o $@ $^

-include $(TOP_Q24_OBJ)/regs_header.d

KRK_NO_RTL_TESTS += regs_header_24
$(eval $(call krk_cmd_test,regs_header_24,$(TOP_Q24_DIR)/regs_header sw/krk_regs.h,bash -c \
  '$(CC) -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -DKRK_QUBITS=$(TOP_Q24_QUBITS) -x c sw/krk_regs.h && \
  echo "C compile of sw/krk_regs.h at $(TOP_Q24_QUBITS) qubits passed" && exec $(TOP_Q24_DIR)/regs_header'))

top-tb-reduced: $(TOP_REDUCED_DIR)/full/Vkrk_full__ALL.a $(TOP_REDUCED_DIR)/drive/Vkrk_drive__ALL.a \
  $(TOP_REDUCED_DIR)/krk_top_full $(TOP_REDUCED_DIR)/krk_top_drive

top-tb-24: $(TOP_Q24_DIR)/full/Vkrk_full__ALL.a $(TOP_Q24_DIR)/drive/Vkrk_drive__ALL.a $(TOP_Q24_DIR)/krk_top_full \
  $(TOP_Q24_DIR)/krk_top_drive $(TOP_Q24_DIR)/krk_top_two

.PHONY: top-tb top-tb-reduced top-tb-24 top-tb-24-objects

# A top-level test: make name (top_ is prepended), test, executable (full,
# drive or two) and seed
define krk_top_test
$(call krk_cmd_test,top_$(1),$(TOP_TB_DIR)/krk_top_$(3),$(TOP_TB_DIR)/krk_top_$(3) +test=$(2) \
  +seed=$(or $(SEED),$(4)) +verilator+seed+$(or $(SEED),$(4)) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,top_$(1)))
endef

# A test of the full chip at the reduced size: make name (top_ is prepended
# and _reduced appended), test and seed
define krk_top_reduced_test
$(call krk_cmd_test,top_$(1)_reduced,$(TOP_REDUCED_DIR)/krk_top_full,$(TOP_REDUCED_DIR)/krk_top_full \
  +test=$(2) +seed=$(or $(SEED),$(3)) +verilator+seed+$(or $(SEED),$(3)) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,top_$(1)_reduced))
$(call krk_top_test_link,$(2),$(TOP_REDUCED_OBJ),$(TOP_REDUCED_DIR)/krk_top_full)
endef

# A test at 24 qubits: make name (top_ is prepended and _24 appended), test,
# executable (full, drive or two) and seed
define krk_top_test_24
$(call krk_cmd_test,top_$(1)_24,$(TOP_Q24_DIR)/krk_top_$(3),$(TOP_Q24_DIR)/krk_top_$(3) +test=$(2) \
  +seed=$(or $(SEED),$(4)) +verilator+seed+$(or $(SEED),$(4)) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,top_$(1)_24))
$(call krk_top_test_link,$(2),$(TOP_Q24_OBJ),$(TOP_Q24_DIR)/krk_top_$(3))
endef

# The same for the drive-only chip at the reduced size
define krk_top_reduced_drive_test
$(call krk_cmd_test,top_$(1)_reduced,$(TOP_REDUCED_DIR)/krk_top_drive,$(TOP_REDUCED_DIR)/krk_top_drive \
  +test=$(2) +seed=$(or $(SEED),$(3)) +verilator+seed+$(or $(SEED),$(3)) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,top_$(1)_reduced))
$(call krk_top_test_link,$(2),$(TOP_REDUCED_OBJ),$(TOP_REDUCED_DIR)/krk_top_drive)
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
$(eval $(call krk_top_test,ingress_clear_cycle,ingress_clear_cycle,full,25))
$(eval $(call krk_top_test,random_reset,random_reset,full,24))
$(eval $(call krk_top_test,capture_raw,capture_raw,full,41))
$(eval $(call krk_top_test,capture_mixer,capture_mixer,full,42))
$(eval $(call krk_top_test,capture_rules,capture_rules,full,43))
$(eval $(call krk_top_test,capture_dc_write,capture_dc_write,full,44))
$(eval $(call krk_top_test,capture_phase_load,capture_phase_load,full,45))
$(eval $(call krk_top_test,capture_exact,capture_exact,full,46))
$(eval $(call krk_top_test,capture_source_start,capture_source_start,full,40))
$(eval $(call krk_top_test,drive_only,drive_only,drive,31))
$(eval $(call krk_top_test,host_drive,host,drive,32))
$(eval $(call krk_top_test,halts_drive,halts,drive,33))
$(eval $(call krk_top_test,two_chip_sync,two_chip_sync,two,41))
$(eval $(call krk_top_test,link_latency,link_latency,two,42))
$(eval $(call krk_top_test,link_packet,link_packet,two,43))
$(eval $(call krk_top_test,link_loss,link_loss,two,44))
$(eval $(call krk_top_test,link_errors,link_errors,two,45))
$(eval $(call krk_top_test,link_resets,link_resets,two,46))
$(eval $(call krk_top_test,link_random,link_random,two,47))
$(eval $(call krk_top_test,link_idle_inside,link_idle_inside,two,48))
$(eval $(call krk_top_test,link_bad_count,link_bad_count,two,49))
$(eval $(call krk_top_test,capture_drive,capture_drive,drive,44))
$(eval $(call krk_top_test,record_order,record_order,full,41))
$(eval $(call krk_top_test,record_rate,record_rate,full,42))
$(eval $(call krk_top_test,dma_ring,dma_ring,full,43))
$(eval $(call krk_top_test,dma_error,dma_error,full,44))
$(eval $(call krk_top_test,dma_soft_reset,dma_soft_reset,full,45))
$(eval $(call krk_top_test,dma_coalesce,dma_coalesce,full,46))
$(eval $(call krk_top_test,dma_full_ring,dma_full_ring,full,47))
$(eval $(call krk_top_test,record_refused,record_refused,full,49))
$(eval $(call krk_top_test,record_drive,record_drive,drive,48))
$(eval $(call krk_top_test,dma_reset_response,dma_reset_response,full,50))
$(eval $(call krk_top_test,link_tx_drop,link_tx_drop,two,51))
$(eval $(call krk_top_test,link_rx_drops,link_rx_drops,drive,56))
$(eval $(call krk_top_test,link_tx_reset_after,link_tx_reset_after,two,57))
$(eval $(call krk_top_test,link_tx_disable,link_tx_disable,two,58))
$(eval $(call krk_top_test,link_rx_reset_packet,link_rx_reset_packet,two,59))
$(eval $(call krk_top_test,link_rx_header_after,link_rx_header_after,two,60))
$(eval $(call krk_top_test,record_paced,record_paced,full,53))
$(eval $(call krk_top_test,record_stall,record_stall,full,54))
$(eval $(call krk_top_test,dma_setup_overflow,dma_setup_overflow,full,55))
$(eval $(call krk_top_test,dma_drop_turns,dma_drop_turns,full,56))

# Resets under traffic, each followed at once by an access
$(eval $(call krk_top_test,chip_reset_traffic,chip_reset_traffic,full,61))
$(eval $(call krk_top_test,dma_reset_record_after,dma_reset_record_after,full,62))
$(eval $(call krk_top_test,seq_reset_release,seq_reset_release,full,63))
$(eval $(call krk_top_test,capture_reset_release,capture_reset_release,full,64))
$(eval $(call krk_top_test,start_release,start_release,full,67))
$(eval $(call krk_top_test,start_time_compare,start_time_compare,full,68))

# Every readable register against its reset value, after three chip resets
$(eval $(call krk_top_test,register_reset,register_reset,full,69))
$(eval $(call krk_top_test,register_reset_drive,register_reset,drive,70))

# Load retirement, load count and booking
$(eval $(call krk_top_test,load_backward,load_backward,full,41))
$(eval $(call krk_top_test,epoch_loads,epoch_loads,full,42))
$(eval $(call krk_top_test,booking_stagger,booking_stagger,full,43))
$(eval $(call krk_top_test,acquire_stranded,acquire_stranded,full,44))
$(eval $(call krk_top_test,parity_load,parity_load,full,45))
$(eval $(call krk_top_test,open_wait,open_wait,full,45))
$(eval $(call krk_top_test,retire_booking,retire_booking,full,46))
$(eval $(call krk_top_test,retire_run_booking,retire_run_booking,full,48))
$(eval $(call krk_top_test,booking_first_word,booking_first_word,full,49))
$(eval $(call krk_top_test,commit_result,commit_result,full,47))

# Periodic chains that meet late
$(eval $(call krk_top_test,periodic_late,periodic_late,full,65))
$(eval $(call krk_top_test,periodic_late_acquire,periodic_late_acquire,full,66))
$(eval $(call krk_top_test,rearm_buffer,rearm_buffer,full,68))
$(eval $(call krk_top_test,chain_end_buffer,chain_end_buffer,full,72))
$(eval $(call krk_top_test,chain_end_acquire,chain_end_acquire,full,73))
$(eval $(call krk_top_test,rearm_push_wait,rearm_push_wait,full,74))
$(eval $(call krk_top_test,late_behind_record,late_behind_record,full,75))
$(eval $(call krk_top_test,acquire_held_chain_end,acquire_held_chain_end,full,76))
$(eval $(call krk_top_test,queue_cancel,queue_cancel,full,69))
$(eval $(call krk_top_test,queue_cancel_acquire,queue_cancel_acquire,full,70))

# Event queues at host timestamp loads, on both chips and at 24 qubits
$(eval $(call krk_top_test,load_due,load_due,full,77))
$(eval $(call krk_top_test,load_due_drive,load_due,drive,78))
$(eval $(call krk_top_test_24,load_due,load_due,full,77))

# Events due at sync alignments, realignments and glitches, on both builds,
# at both sizes and on two chips given one pulse
$(eval $(call krk_top_test,sync_due,sync_due,full,77))
$(eval $(call krk_top_test,sync_due_drive,sync_due,drive,78))
$(eval $(call krk_top_test,sync_due_two,sync_due_two,two,79))
$(eval $(call krk_top_test_24,sync_due,sync_due,full,77))
$(eval $(call krk_top_test_24,sync_due_two,sync_due_two,two,79))
$(eval $(call krk_top_test,sync_due_missing,sync_due_missing,full,80))
$(eval $(call krk_top_test_24,sync_due_missing,sync_due_missing,full,80))
$(eval $(call krk_top_test,sync_due_alarm_time,sync_due_alarm_time,full,81))
$(eval $(call krk_top_test_24,sync_due_alarm_time,sync_due_alarm_time,full,81))

# Back-to-back windows of the minimum length, at every size built
$(eval $(call krk_top_test,min_windows,min_windows,full,71))
$(eval $(call krk_top_reduced_test,min_windows,min_windows,71))

# Format version 2: the VERSION register, masks from registers, the link
# version and channel range, and the windows of absent units, at both sizes
$(eval $(call krk_top_test,version_register,version_register,full,81))
$(eval $(call krk_top_test,version_register_drive,version_register,drive,82))
$(eval $(call krk_top_reduced_test,version_register,version_register,81))
$(eval $(call krk_top_reduced_drive_test,version_register_drive,version_register,82))
$(eval $(call krk_top_test,parity_masks,parity_masks,full,83))
$(eval $(call krk_top_reduced_test,parity_masks,parity_masks,83))
$(eval $(call krk_top_test,barrier_masks,barrier_masks,full,84))
$(eval $(call krk_top_reduced_test,barrier_masks,barrier_masks,84))
$(eval $(call krk_top_test,link_version,link_version,drive,85))
$(eval $(call krk_top_reduced_test,link_version,link_version,85))
$(eval $(call krk_top_test,link_channel_range,link_channel_range,drive,86))
$(eval $(call krk_top_reduced_test,link_channel_range,link_channel_range,86))
$(eval $(call krk_top_reduced_drive_test,link_channel_range_drive,link_channel_range,87))
$(eval $(call krk_top_test,absent_windows,absent_windows,full,88))
$(eval $(call krk_top_test,absent_windows_drive,absent_windows,drive,89))
$(eval $(call krk_top_reduced_test,absent_windows,absent_windows,88))

# The set of tests of any size that also runs at 24 qubits: the latency of
# every channel, the record rate, the link, waits across it and the resets
$(eval $(call krk_top_test_24,latency,latency,full,13))
$(eval $(call krk_top_test_24,active_reset,active_reset,full,12))
$(eval $(call krk_top_test_24,record_rate,record_rate,full,42))
$(eval $(call krk_top_test_24,chip_reset_traffic,chip_reset_traffic,full,61))
$(eval $(call krk_top_test_24,min_windows,min_windows,full,71))
$(eval $(call krk_top_test_24,version_register,version_register,full,81))
$(eval $(call krk_top_test_24,absent_windows,absent_windows,full,88))
$(eval $(call krk_top_test_24,link_latency,link_latency,two,42))
$(eval $(call krk_top_test_24,link_packet,link_packet,two,43))
$(eval $(call krk_top_test_24,link_loss,link_loss,two,44))
$(eval $(call krk_top_test_24,parity_remote,parity_remote,two,55))

# Tests of the 24-qubit chip, also run at sixteen qubits: a flooding channel
# beside full-rate windows, a short window inside a long one, every channel's
# result across the link in one cycle, parity and waits on the upper channels,
# a barrier of every sequencer and the highest feedline
$(eval $(call krk_top_test,flood_refused,flood_refused,full,91))
$(eval $(call krk_top_test,short_in_long,short_in_long,full,92))
$(eval $(call krk_top_test,link_24_results,link_24_results,two,93))
$(eval $(call krk_top_test,wide_parity,wide_parity,full,94))
$(eval $(call krk_top_test,wide_barrier,wide_barrier,full,95))
$(eval $(call krk_top_test,wide_barrier_drive,wide_barrier,drive,96))
$(eval $(call krk_top_test,third_feedline,third_feedline,full,97))
$(eval $(call krk_top_test_24,flood_refused,flood_refused,full,91))
$(eval $(call krk_top_test_24,short_in_long,short_in_long,full,92))
$(eval $(call krk_top_test_24,link_24_results,link_24_results,two,93))
$(eval $(call krk_top_test_24,wide_parity,wide_parity,full,94))
$(eval $(call krk_top_test_24,wide_barrier,wide_barrier,full,95))
$(eval $(call krk_top_test_24,rearm_buffer,rearm_buffer,full,68))
$(eval $(call krk_top_test_24,rearm_push_wait,rearm_push_wait,full,74))
$(eval $(call krk_top_test_24,third_feedline,third_feedline,full,97))
$(eval $(call krk_top_test_24,link_pass_drop,link_pass_drop,two,98))

# Robustness soak: the short form runs in make test, make soak runs the long
# one outside it
$(eval $(call krk_top_test,soak,soak,full,44))
$(eval $(call krk_top_test_24,soak,soak,full,44))
$(eval $(call krk_top_test,soak_frozen_pair,soak_frozen_pair,full,46))
$(eval $(call krk_top_test,soak_two,soak_two,two,47))
$(eval $(call krk_top_test,frozen_short,frozen_short,full,52))
$(eval $(call krk_top_test,frozen_fair,frozen_fair,full,53))
$(eval $(call krk_top_test,frozen_run_write,frozen_run_write,full,54))
$(eval $(call krk_top_test,parity_remote,parity_remote,two,55))

# The soaks run at 16 qubits, or at 24 with SOAK_QUBITS=24
SOAK_QUBITS ?= 16

# Link the long soaks at 24 qubits too
$(TOP_Q24_DIR)/krk_top_full: $(call krk_top_test_object,soak_long,$(TOP_Q24_OBJ))
$(TOP_Q24_DIR)/krk_top_two: $(call krk_top_test_object,soak_two_long,$(TOP_Q24_OBJ))
SOAK_DIR := $(if $(filter 24,$(SOAK_QUBITS)),$(TOP_Q24_DIR),$(TOP_TB_DIR))
SOAK_SUFFIX := $(if $(filter 24,$(SOAK_QUBITS)),_24)

.PHONY: soak
soak: $(SOAK_DIR)/krk_top_full
	@rm -f $(BUILD)/tests/soak_long$(SOAK_SUFFIX)/result
	@scripts/run-test.sh soak_long$(SOAK_SUFFIX) $(BUILD)/tests/soak_long$(SOAK_SUFFIX) $(or $(TIMEOUT_soak_long$(SOAK_SUFFIX)),7200) \
	  $(SOAK_DIR)/krk_top_full +test=soak_long +seed=$(or $(SEED),45) +verilator+seed+$(or $(SEED),45) \
	  +verilator+rand+reset+2 +cycles=50000000
	@scripts/test-summary.sh $(BUILD)/tests dv/known_issues.txt soak_long$(SOAK_SUFFIX)

# Two-chip robustness soak, long form, outside make test
.PHONY: soak-two
soak-two: $(SOAK_DIR)/krk_top_two
	@rm -f $(BUILD)/tests/soak_two_long$(SOAK_SUFFIX)/result
	@scripts/run-test.sh soak_two_long$(SOAK_SUFFIX) $(BUILD)/tests/soak_two_long$(SOAK_SUFFIX) $(or $(TIMEOUT_soak_two_long$(SOAK_SUFFIX)),7200) \
	  $(SOAK_DIR)/krk_top_two +test=soak_two_long +seed=$(or $(SEED),48) +verilator+seed+$(or $(SEED),48) \
	  +verilator+rand+reset+2 +cycles=50000000
	@scripts/test-summary.sh $(BUILD)/tests dv/known_issues.txt soak_two_long$(SOAK_SUFFIX)
