# M02 sets a tie-off that the no-G-stage walker never reads. Proved on the nog build, with every
# unit except the walker kept as a black box, since only the walker takes the G-cache result.
[gold]
read_verilog -lib -I @gold@/rtl @gold@/rtl/abt_*.v
read_verilog -overwrite -I @gold@/rtl @gold@/rtl/abt_top.v @gold@/rtl/abt_walker.v @gold@/rtl/abt_walker_step.v
hierarchy -top abt_top -chparam GSTAGE_EN 0 -chparam XLINK_EN 1
prep -top abt_top -flatten

[gate]
read_verilog -lib -I @gate@/rtl @gate@/rtl/abt_*.v
read_verilog -overwrite -I @gate@/rtl @gate@/rtl/abt_top.v @gate@/rtl/abt_walker.v @gate@/rtl/abt_walker_step.v
hierarchy -top abt_top -chparam GSTAGE_EN 0 -chparam XLINK_EN 1
prep -top abt_top -flatten

# the tied nets differ by construction, so only what they drive is compared
[match *]
gold-nomatch *gc_lk_ppn
gold-nomatch *gc_ppn

[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc
