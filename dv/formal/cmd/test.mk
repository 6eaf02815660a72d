FORMAL_TARGETS += formal-cmd

.PHONY: formal-cmd
formal-cmd:
	@mkdir -p $(BUILD)/formal-cmd
	sby -f -d $(BUILD)/formal-cmd/prove dv/formal/cmd/gb_cmd.sby prove
