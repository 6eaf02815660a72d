FORMAL_TARGETS += formal-param

.PHONY: formal-param
formal-param:
	@mkdir -p $(BUILD)/formal-param
	sby -f -d $(BUILD)/formal-param/ctrl dv/formal/param/gb_param_ctrl.sby
