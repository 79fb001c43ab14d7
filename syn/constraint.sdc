# Aberlour-TLB timing constraints, one 400 MHz clock (ASAP7 units are ps)
current_design abt_top

set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets. The core request ready is a same-cycle grant, so its
# input-to-output path gets what the two external budgets leave.
set in_max 600
set in_min 50
set out_max 600
set out_min 50

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $in_max -clock core_clock $inputs
set_input_delay -min $in_min -clock core_clock $inputs
set_output_delay -max $out_max -clock core_clock [all_outputs]
set_output_delay -min $out_min -clock core_clock [all_outputs]
