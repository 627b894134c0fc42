# Netlist job runs

# Each run lays out one job set from the model, runs it on the synthesized
# reduced top under its own memory timing and seed, and compares the result
# with the model. Every run takes all the jobs in one ring; its seed sets the
# data and the memory's random latencies, stalls and return order.
GATE_RUNS := a b c d

# Reads 30 to 70 cycles, ready bursts in any order, writes 10 to 40 cycles
GATE_SET_a := all
GATE_SEED_a := 201
GATE_MEMORY_a := +read_latency=30 +read_jitter=40 +write_latency=10 +write_jitter=30 +r_stall=20 \
  +other_stall=15 +b_stall=25 +in_order=0 +b_in_order=0 +queue_depth=8

# Reads 60 to 120 cycles in order, heavy stalls, write responses in any order
GATE_SET_b := all
GATE_SEED_b := 202
GATE_MEMORY_b := +read_latency=60 +read_jitter=60 +write_latency=40 +write_jitter=60 +r_stall=40 \
  +other_stall=30 +b_stall=50 +in_order=1 +b_in_order=0 +queue_depth=4

# Reads 2 to 8 cycles with most R beats stalled, write responses held back
GATE_SET_c := all
GATE_SEED_c := 203
GATE_MEMORY_c := +read_latency=2 +read_jitter=6 +write_latency=0 +write_jitter=4 +r_stall=60 \
  +other_stall=5 +b_stall=70 +in_order=0 +b_in_order=1 +queue_depth=16

# The two sparse jobs alone, whose ARRAY_STEPS no aborted array job
# disturbs, under the timing of run b
GATE_SET_d := sparse
GATE_SEED_d := 204
GATE_MEMORY_d := $(GATE_MEMORY_b)
