# Repair of slew and capacitance after the hold repair of clock-tree synthesis.
# The hold repair does not check slew, and in stn_siso one of its delay cells
# drove 0.077 pF of wire to a macro address pin at 0.66 ns against 0.595 ns.
# The units without a repair after global routing have no later repair_design.
estimate_parasitics -placement
repair_design_helper
detailed_placement
check_placement -verbose
