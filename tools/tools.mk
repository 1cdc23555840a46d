# synthesis lint: $(call synth_lint,TOP,NAME=VALUE..,FILE_LIST)
# refuses latches, combinational loops, undriven and multiply driven nets
synth_lint = gatesyn lint --top $(1) --rules chip --no-latches $(addprefix -G ,$(2)) -f $(3)

# simulator taking Verilator's options, for SIM=sim2, the second simulator
SIM2_VERILATE = poppy verilate

