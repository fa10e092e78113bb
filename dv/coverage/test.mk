include $(IW_ROOT)/dv/coverage/coverage.mk
