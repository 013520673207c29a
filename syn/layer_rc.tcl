source $::env(PLATFORM_DIR)/setRC.tcl

# UPPER LAYERS
# The platform gives M8 and M9 no resistance or capacitance, so the estimates before extraction took
# wires on them as free. Resistance is that of the platform's extraction rules at minimum width, and
# capacitance is that of M7, whose coupling at minimum spacing the rules put within 5% of M8 and M9.
set_layer_rc -layer M8 -resistance 8.44656E-03 -capacitance 1.47030E-01
set_layer_rc -layer M9 -resistance 8.89465E-03 -capacitance 1.47030E-01
