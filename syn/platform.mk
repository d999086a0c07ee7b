# Print one layout setting, as the platform resolves it
include $(DESIGN_CONFIG)
include $(PLATFORM_DIR)/config.mk

print-%:
	@echo $($*)
