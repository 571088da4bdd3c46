# =============================================================================
# gatelevel.mk : simulator commands for the synthesized netlist
# =============================================================================

# -----------------------------------------------------------------------------
# Netlist simulation
# -----------------------------------------------------------------------------
# The cell models run with their specify blocks off, so every gate switches in
# zero time and the run is cycle-exact with the RTL. Registers and latches
# start unknown; nothing but the reset may set them.
# $(call sim_gate,FILES,SEED,PLUSARGS,SECOND_TOP)
sim_gate = $(SIM_BIN) sim $(1) --top tb_top --top $(4) --seed $(2) \
           --timescale 1ps/1ps -nospecify $(3)

# Same run with a VCD of the whole netlist, written by a third top. The power
# runs go two at a time, so each simulates on at most SIM_THREADS threads.
SIM_THREADS ?= 2
# $(call sim_gate_dump,FILES,SEED,PLUSARGS,SECOND_TOP,DUMP_TOP)
sim_gate_dump = $(SIM_BIN) sim $(1) --top tb_top --top $(4) --top $(5) --seed $(2) \
                --timescale 1ps/1ps -nospecify --threads $(SIM_THREADS) $(3)
