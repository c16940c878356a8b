# formal: SymbiYosys proofs of the harnesses in dv/formal; each must end in PASS

FORMAL_DIR   := $(BUILD)/formal
FORMAL_TASKS := secded_data secded_tag secded_dir fifo_registered fifo_fall_through rr_arb \
                tagpipe_lock ingress_credit tracker_cam reloc_bitmap tagpipe_decide \
                quiesce_bound ingress_port
SBY          ?= sby

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_TASKS))
	@echo "formal: $(words $(FORMAL_TASKS)) proofs passed"

formal-%:
	@mkdir -p $(FORMAL_DIR)/$*
	@TMPDIR=/tmp timeout 900 $(SBY) -f --prefix $(FORMAL_DIR)/$*/fv dv/formal/formal.sby $* > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_DIR)/$*.log | tail -1); \
	echo "formal $*: $${status:-no result}"; test "$$status" = PASS
