# Loss calibration unit test

ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/loss_calib
SEEDS     ?= $(shell cat $(ROOT)/dv/tests/cases/loss_calib_seeds.txt)
INTERVALS ?= 4
DELAY_CLASSES ?= 4 2

# Sources are named relative to the root, so that ccache can reuse the C++ of
# one copy of the tree in another.
SOURCES = rtl/sqm_pkg.sv \
          rtl/sqm_loss_calib_divider.sv \
          rtl/sqm_loss_calib_meter.sv \
          rtl/sqm_loss_calib_counter.sv \
          rtl/sqm_loss_calib.sv \
          dv/unit/loss_calib/loss_calib_model.sv \
          dv/unit/loss_calib/tb_loss_calib.sv

VERILATOR_FLAGS = --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
                  --top-module tb_loss_calib

.PHONY: test build
test: build
	@passed=0; failed=0; \
	for n in $(DELAY_CLASSES); do for s in $(SEEDS); do \
	  echo "loss_calib: $$n delay classes, seed $$s"; \
	  $(BUILD_DIR)/dc$$n/tb_loss_calib +seed=$$s +intervals=$(INTERVALS) \
	    > $(BUILD_DIR)/dc$$n/seed$$s.log 2>&1 || true; \
	  grep -E "^(PASS|FAIL)" $(BUILD_DIR)/dc$$n/seed$$s.log | head -5; \
	  if grep -q "^PASS tb_loss_calib" $(BUILD_DIR)/dc$$n/seed$$s.log; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; done; \
	echo "loss_calib: $$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -gt 0

build: $(foreach n,$(DELAY_CLASSES),$(BUILD_DIR)/dc$(n)/tb_loss_calib)

$(BUILD_DIR)/dc%/tb_loss_calib: $(addprefix $(ROOT)/,$(SOURCES))
	@echo "loss_calib: building with $* delay classes"
	@mkdir -p $(@D)
	cd $(ROOT) && root=$(ROOT) && . scripts/ccache_env.sh && verilator $(VERILATOR_FLAGS) -GNUM_DELAY_CLASSES=$* -Mdir $(@D)/obj -o ../tb_loss_calib \
	  $(SOURCES) > $(@D)/build.log 2>&1 || (tail -20 $(@D)/build.log; exit 1)
