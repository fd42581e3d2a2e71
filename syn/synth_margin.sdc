# Synthesis margin, read by synthesis alone on top of cps_engine.sdc
# The netlist is built under a 5% late derate, which leaves room for what layout adds to
# the estimate of synthesis. The reports of synthesis are timed without it.
set_timing_derate -late 1.05
