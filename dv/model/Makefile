# Murphi protocol models, run outside CI
BUILD_DIR ?= ../../build/model
CC := cc
CFLAGS := -O2 -mcx16
RUNS := buffer_sched buffer_best buffer_ring rsvpipe

.PHONY: all
all: $(addprefix $(BUILD_DIR)/,$(addsuffix .pass,$(RUNS)))

# message model configurations
$(BUILD_DIR)/buffer_sched.m: mtm_buffer.m | $(BUILD_DIR)
	sed -e 's/^  UseBest: .*;/  UseBest: false;/' -e 's/^  UseRing: .*;/  UseRing: false;/' \
	    -e 's/^  UsePool: .*;/  UsePool: false;/' $< > $@

$(BUILD_DIR)/buffer_best.m: mtm_buffer.m | $(BUILD_DIR)
	sed -e 's/^  UseSched: .*;/  UseSched: false;/' -e 's/^  UseRing: .*;/  UseRing: false;/' \
	    -e 's/^  UseSecond: .*;/  UseSecond: false;/' -e 's/^  BeMin: .*;/  BeMin: 3;/' $< > $@

$(BUILD_DIR)/buffer_ring.m: mtm_buffer.m | $(BUILD_DIR)
	sed -e 's/^  UseSched: .*;/  UseSched: false;/' -e 's/^  UseBest: .*;/  UseBest: false;/' $< > $@

$(BUILD_DIR)/rsvpipe.m: mtm_rsvpipe.m | $(BUILD_DIR)
	cp $< $@

$(BUILD_DIR)/%.pass: $(BUILD_DIR)/%.m
	rumur --output $(BUILD_DIR)/$*.c $<
	$(CC) $(CFLAGS) -o $(BUILD_DIR)/$* $(BUILD_DIR)/$*.c -lpthread
	timeout 300 $(BUILD_DIR)/$* | tee $(BUILD_DIR)/$*.log
	grep -q "No error found" $(BUILD_DIR)/$*.log
	touch $@

$(BUILD_DIR):
	mkdir -p $@
