# called as make -C model from the top; BUILD is relative to the top unless absolute
BUILD ?= build
MODEL_BUILD := $(if $(filter /%,$(BUILD)),$(BUILD),$(abspath ../$(BUILD)))/model

.PHONY: all
all:
	bash run.sh $(MODEL_BUILD)
