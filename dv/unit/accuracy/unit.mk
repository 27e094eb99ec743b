# Readout accuracy against the float model

ACCURACY_TB := $(BUILD)/top-tb/krk_top_full
ACCURACY_DRIVER := $(PYTHON) dv/py/accuracy.py --seed $(or $(SEED),31) --tb $(ACCURACY_TB)
ACCURACY_DEPENDENCIES := $(ACCURACY_TB) $(sort $(wildcard dv/py/*.py))
ACCURACY_SHOTS ?= 200000
ACCURACY_PARTS ?= 1

# The top-level testbench rule comes from dv/top/top.mk, read after this file
$(eval $(call krk_cmd_test,accuracy,$(ACCURACY_DEPENDENCIES),$(ACCURACY_DRIVER) --shots 2048 \
  --dir $(BUILD)/tests/accuracy/run --coverage $(call krk_coverage_file,accuracy)))

# Tones and noise two and a half times as loud, up to about 1,500 codes
$(eval $(call krk_cmd_test,accuracy_loud,$(ACCURACY_DEPENDENCIES),$(ACCURACY_DRIVER) --shots 1024 --gain 2.5 \
  --dir $(BUILD)/tests/accuracy_loud/run --coverage $(call krk_coverage_file,accuracy_loud)))

# The loud tones again in the longest window, where the IQ is largest
$(eval $(call krk_cmd_test,accuracy_long,$(ACCURACY_DEPENDENCIES),$(ACCURACY_DRIVER) --shots 1024 --gain 2.5 \
  --length 1024 --period 1088 --dir $(BUILD)/tests/accuracy_long/run \
  --coverage $(call krk_coverage_file,accuracy_long)))

# Plain tones at round fractions of the sample rate, where the NCO phases
# repeat within the window, each under the constant weight and random weights
ACCURACY_ROUND_GRID := 1/16 1/32 1/48 2/48 5/48 7/48 11/48 1/12
$(eval $(call krk_cmd_test,accuracy_round_grid,$(ACCURACY_DEPENDENCIES),$(PYTHON) dv/py/accuracy.py \
  --seed $(or $(SEED),47) --tb $(ACCURACY_TB) --shots 768 --length 1024 --period 1088 \
  --tones $(ACCURACY_ROUND_GRID) --amplitudes 600 1800 --noise 30 --dir $(BUILD)/tests/accuracy_round_grid/run \
  --coverage $(call krk_coverage_file,accuracy_round_grid)))

# Tones at fs/4, fs/8 and 3fs/8 under PHASE of zero and of each quarter turn,
# where every lane meets the same few table phases in every cycle
$(eval $(call krk_cmd_test,accuracy_phase_grid,$(ACCURACY_DEPENDENCIES),$(PYTHON) dv/py/accuracy.py \
  --seed $(or $(SEED),53) --tb $(ACCURACY_TB) --shots 2880 --length 1024 --period 1088 \
  --tones 1/4 1/8 3/8 --phases 0 1/4 1/2 3/4 random --amplitudes 600 1800 --noise 30 \
  --dir $(BUILD)/tests/accuracy_phase_grid/run --coverage $(call krk_coverage_file,accuracy_phase_grid)))

# Noiseless tones of 2,040 codes, just inside the converter's full scale, at
# every word above. The frozen-lane detector is off because such a trace holds
# runs of one code.
$(eval $(call krk_cmd_test,accuracy_full_scale,$(ACCURACY_DEPENDENCIES),$(PYTHON) dv/py/accuracy.py \
  --seed $(or $(SEED),59) --tb $(ACCURACY_TB) --shots 2816 --length 1024 --period 1088 \
  --tones 1/4 1/8 3/8 $(ACCURACY_ROUND_GRID) --phases 0 random --amplitudes 2040 --noise 0 \
  --dir $(BUILD)/tests/accuracy_full_scale/run --coverage $(call krk_coverage_file,accuracy_full_scale)))

# Tones detuned from a round-grid word under weights that turn every 2 to 16
# cycles. The fs/4 channels and the tones W, A, B, C and D are the failing
# cases of design review row NM-3. Paired channels turn both ways, so one
# tone meets weights that follow its baseband and weights that match it.
ACCURACY_ROTATING_WEIGHTS := 1/4:3:0x0A3D70A4 1/4:-3:0x0A3D70A4 1/4:8:0x0A3D70A4 1/4:-8:0x0A3D70A4 \
  1/4:12:0x0A3D70A4 1/4:-12:0x0A3D70A4 1/4:16:0x0A3D70A4 1/4:2:0x12345678 \
  1/8:4 1/8:-4 1/8:5 1/8:-5 1/8:6 1/8:-6 1/8:7 1/8:-7 \
  1/12:9 1/12:-9 1/12:10 1/12:-10 1/12:11 1/12:-11 1/12:13 1/12:-13 \
  5/48:14 5/48:-14 5/48:15 5/48:-15 7/48:2 7/48:-2 7/48:16 7/48:-16
ACCURACY_ROTATING_TONES := W=1/4:3:1909.48:0x0A3D70A4:1.5628 A=1/4:0:2000:0x12345678:27/64 \
  B=1/4:3:1800 C=1/4:8:1750 D=1/4:12:1500 1/4:-3:2040 1/4:-8:1500 1/4:-12:2040 1/4:-16:1800 1/4:2:2040 \
  1/8:4:2040 1/8:-4:1500 1/8:5:1800 1/8:-5:2040 1/8:6:1500 1/8:-6:1800 1/8:7:2040 1/8:-7:1500 1/8:0:2040 \
  1/12:9:2040 1/12:-9:1500 1/12:10:1800 1/12:-10:2040 1/12:11:1500 1/12:-11:1800 1/12:13:2040 \
  1/12:-13:1500 1/12:0:2040 \
  5/48:14:2040 5/48:-14:1500 5/48:15:1800 5/48:-15:2040 5/48:0:1800 \
  7/48:2:2040 7/48:-2:1500 7/48:16:1800 7/48:-16:2040 7/48:0:1500
$(eval $(call krk_cmd_test,accuracy_rotating,$(ACCURACY_DEPENDENCIES),$(PYTHON) dv/py/accuracy.py \
  --seed $(or $(SEED),61) --tb $(ACCURACY_TB) --shots 2560 --length 1024 --period 1088 \
  --rotating $(ACCURACY_ROTATING_WEIGHTS) --detuned $(ACCURACY_ROTATING_TONES) --noise 0 30 \
  --dir $(BUILD)/tests/accuracy_rotating/run --coverage $(call krk_coverage_file,accuracy_rotating)))

# Run the full shot count and print every figure. ACCURACY_PARTS splits the
# rounds over that many testbench processes, with the same trace and checks.
.PHONY: accuracy
accuracy: $(ACCURACY_DEPENDENCIES)
	@$(ACCURACY_DRIVER) --shots $(ACCURACY_SHOTS) --parts $(ACCURACY_PARTS) --dir $(BUILD)/accuracy
