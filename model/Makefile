RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
LDLIBS ?= -lpthread
TIME_LIMIT ?= 300
BUILD ?= build

MODELS := event_protocol event_protocol_deep event_output event_output_deep

# the message model again with a fourth L1A in flight
$(BUILD)/event_protocol_deep.m: SIZES := HISTORY=4

# the output model again with the run queue of the design, one slot and runs of one L1A
$(BUILD)/event_output_deep.m: SIZES := SLOTS=1 L1A_DEPTH=16 BUSY_LEVEL=1 RUN_DEPTH=16 RUN_LENGTH=1 LOST_LENGTH=1 PENDING=17

.PHONY: all clean
.SECONDARY:

all: $(MODELS:%=$(BUILD)/%.log)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --deadlock-detection off --output $@ $<

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --deadlock-detection off --output $@ $<

$(BUILD)/%_deep.m: %.m | $(BUILD)
	cp $< $@.part
	@set -e; for size in $(SIZES); do \
	  name=$${size%=*}; \
	  grep -q "^  $$name: " $@.part || { echo "$< has no constant $$name"; exit 1; }; \
	  sed -i "s/^  $$name: .*/  $$name: $${size#*=};/" $@.part; \
	done
	mv $@.part $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

# a violation, an uncovered cover point or a run past the limit fails the target
$(BUILD)/%.log: $(BUILD)/%
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) ./$< > $@.part 2>&1; status=$$?; \
	end=$$(date +%s); \
	echo "$*: exit $$status after $$((end - start)) s" >> $@.part; \
	grep -E 'states,|cover|No error|error' $@.part | grep -v 'thread' ; \
	echo "$*: exit $$status after $$((end - start)) s"; \
	if [ $$status -eq 124 ]; then echo "$*: over $(TIME_LIMIT) s"; exit 1; fi; \
	if grep -q 'not hit' $@.part; then echo "$*: cover point not reached"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $@.part; then exit 1; fi; \
	mv $@.part $@

clean:
	rm -rf $(BUILD)
