export DESIGN_NAME = ptd_top_s4
export DESIGN_NICKNAME = s4
PTD_BUILD = s4

include $(dir $(DESIGN_CONFIG))ptd_layout.mk
