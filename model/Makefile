# Murphi models of same-address ordering

BUILD ?= ../build/model
RUMUR := rumur --deadlock-detection stuck
CFLAGS := -O2 -mcx16
LIMIT := timeout 300

MODELS := pdc_msg pdc_pipe
FAULTS := pdc_msg.YOUNGEST_DECIDES \
          pdc_pipe.YOUNGEST_DECIDES \
          pdc_pipe.CLEAR_IN_WINDOW \
          pdc_pipe.COMPARE_IN_FLIGHT \
          pdc_pipe.HOLD_FOR_FORWARDS \
          pdc_pipe.COMPARE_SAME_CYCLE

MAKEFLAGS += --no-builtin-rules
.PHONY: all faults clean
.SECONDARY:
.DELETE_ON_ERROR:

all: $(MODELS:%=$(BUILD)/%.pass)

faults: $(FAULTS:%=$(BUILD)/%.fail)

# A fault model is its model with one switch turned off.
.SECONDEXPANSION:
$(BUILD)/%.m: $$(basename $$*).m
	@mkdir -p $(BUILD)
	sed 's/^\(  $(subst .,,$(suffix $*)) :\) true;/\1 false;/' $< > $@
	grep -q '$(subst .,,$(suffix $*)) : false;' $@

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	$(RUMUR) --threads 2 --output $@ $<

# One thread keeps the search breadth first, so a fault run always stops on
# the same shortest counterexample.
$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --threads 1 --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD)/%.pass: $(BUILD)/%.bin
	$(LIMIT) $< > $(BUILD)/$*.log || { tail -n 60 $(BUILD)/$*.log; exit 1; }
	grep -q 'No error found' $(BUILD)/$*.log
	@grep -A 2 'State Space Explored' $(BUILD)/$*.log | tail -n 1
	touch $@

# The run must stop on a property, not on the time limit.
$(BUILD)/%.fail: $(BUILD)/%.bin
	! $(LIMIT) $< > $(BUILD)/$*.log
	grep -q 'error trace for the error\|liveness property' $(BUILD)/$*.log
	@awk '/error trace for the error/ { f = 1; next } f && NF || /liveness property/ { print; exit }' $(BUILD)/$*.log
	touch $@

clean:
	rm -rf $(BUILD)
