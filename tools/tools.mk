# simulator: compiles and runs in one call, exits non-zero on $error or a failed assertion
SIM_CMD ?= poppy sim --cache $(BUILD)/simcache

# synthesis front end as the elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CMD ?= gatesyn lint --rules chip --no-latches

TOOLS_NEEDED := poppy gatesyn
