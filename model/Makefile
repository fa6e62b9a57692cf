RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
LDLIBS ?= -lpthread
TIME_LIMIT ?= 300
BUILD ?= build

MODELS := event_protocol event_output

.PHONY: all clean
.SECONDARY:

all: $(MODELS:%=$(BUILD)/%.log)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --deadlock-detection off --output $@ $<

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
