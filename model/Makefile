RUMUR       ?= rumur
CC          ?= cc
MODEL_BUILD ?= $(abspath $(CURDIR)/../build/model)
TIME_LIMIT  ?= 300
CFLAGS_MODEL := -O2 -mcx16
RUMUR_FLAGS  := --deadlock-detection stuttering

# Runs that must pass. A cam run is named cam_s<scenario>.
PASS_RUNS := ordering_msg cam_s1 cam_s2 cam_s3 cam_s4 cam_s5

# Runs of an older rule that must find its counterexample, named cam_s<scenario>-<constant>
FAIL_RUNS := cam_s1-OLD_PICK cam_s1-OLD_MERGE cam_s1-NAIVE_MERGE_WAIT cam_s2-OLD_FORWARD \
             cam_s3-OLD_FILL_ORDER cam_s3-OLD_CHECK_UPDATE cam_s4-OLD_SCRUB_DROP \
             cam_s5-SHARED_RESERVE

expect_cam_s1-OLD_PICK         := write picked twice
expect_cam_s1-OLD_MERGE        := write placed before its merged beats landed
expect_cam_s1-NAIVE_MERGE_WAIT := deadlock
expect_cam_s2-OLD_FORWARD      := forwarded from a freed or reused write entry
expect_cam_s3-OLD_FILL_ORDER   := data decoded without its check bytes
expect_cam_s3-OLD_CHECK_UPDATE := check bytes do not match the data
expect_cam_s4-OLD_SCRUB_DROP   := read beat the ordering rules do not allow
expect_cam_s5-SHARED_RESERVE   := deadlock

.PHONY: model check-rumur clean
.SECONDARY:

model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .pass,$(PASS_RUNS)) $(addsuffix .fail,$(FAIL_RUNS)))

check-rumur:
	@command -v $(RUMUR) > /dev/null || { echo "model: rumur is not installed (Debian package rumur)"; exit 1; }

$(MODEL_BUILD):
	mkdir -p $@

# GENERATE
$(MODEL_BUILD)/ordering_msg.m: ordering_msg.m Makefile | $(MODEL_BUILD)
	cp $< $@

scenario = $(firstword $(subst -, ,$(1)))
variant  = $(word 2,$(subst -, ,$(1)))

$(MODEL_BUILD)/cam_s%.m: cam_pipeline.m Makefile | $(MODEL_BUILD)
	sed -e 's/^  SCENARIO: [0-9]*;/  SCENARIO: $(call scenario,$*);/' \
	  $(if $(call variant,$*),-e 's/^  $(call variant,$*): false;/  $(call variant,$*): true;/') $< > $@
	grep -q '^  SCENARIO: $(call scenario,$*);' $@
	$(if $(call variant,$*),grep -q '^  $(call variant,$*): true;' $@)

# Counterexample runs use one thread so that the trace is a shortest one.
$(addprefix $(MODEL_BUILD)/,$(addsuffix .c,$(FAIL_RUNS))): RUMUR_FLAGS += --threads 1

$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m | check-rumur
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(CC) $(CFLAGS_MODEL) -o $@ $< -lpthread

# RUN
$(MODEL_BUILD)/%.pass: $(MODEL_BUILD)/%.bin
	@rm -f $@
	@timeout $(TIME_LIMIT) $< > $(MODEL_BUILD)/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 124 ]; then echo "model: $* ran past $(TIME_LIMIT) s"; exit 1; fi; \
	if ! grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  echo "model: $* FAILED, trace in $(MODEL_BUILD)/$*.log"; exit 1; fi; \
	echo "model: $* passed, $$(sed -n 's/^[[:space:]]*\([0-9]* states\),.* in \([0-9]*s\)\.$$/\1 in \2/p' $(MODEL_BUILD)/$*.log)"
	@touch $@

$(MODEL_BUILD)/%.fail: $(MODEL_BUILD)/%.bin
	@rm -f $@
	@timeout $(TIME_LIMIT) $< > $(MODEL_BUILD)/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 124 ]; then echo "model: $* ran past $(TIME_LIMIT) s"; exit 1; fi; \
	if grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  echo "model: $* found no counterexample, one was expected"; exit 1; fi; \
	if ! grep -qF '$(expect_$*)' $(MODEL_BUILD)/$*.log; then \
	  echo "model: $* failed for another reason than '$(expect_$*)', trace in $(MODEL_BUILD)/$*.log"; exit 1; fi; \
	echo "model: $* found its counterexample ($(expect_$*)), trace in $(MODEL_BUILD)/$*.log"
	@touch $@

clean:
	rm -rf $(MODEL_BUILD)
