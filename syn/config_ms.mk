export DESIGN_NAME = ptd_top_ms
export DESIGN_NICKNAME = ms
PTD_BUILD = ms

include $(dir $(DESIGN_CONFIG))ptd_layout.mk
