include $(dir $(DESIGN_CONFIG))config_d2d.mk

# The units stay modules through layout, so that each routed unit can be checked against its RTL
# alone.
export OPENROAD_HIERARCHICAL = 1
