include $(dir $(DESIGN_CONFIG))config.mk

# The tiles stay modules through layout, so that each routed tile can be checked against its RTL
# alone.
export OPENROAD_HIERARCHICAL = 1
