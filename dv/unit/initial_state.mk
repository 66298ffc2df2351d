# Every variable without an initial value starts from a value drawn from the seed of the
# run, so a rerun with the same +seed starts from the same state.
X_INITIAL := --x-initial unique
initial_state = +verilator+rand+reset+2 +verilator+seed+$(1)
