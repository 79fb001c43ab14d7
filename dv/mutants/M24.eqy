# M24 changes only the width of a zero constant. Proved at the command queue depth and pointer width.
[gold]
read_verilog -sv @gold@/rtl/abt_fifo.v
chparam -set DEPTH 8 -set PTR_W 3 abt_fifo
prep -top abt_fifo

[gate]
read_verilog -sv @gate@/rtl/abt_fifo.v
chparam -set DEPTH 8 -set PTR_W 3 abt_fifo
prep -top abt_fifo

[strategy sby]
use sby
depth 5
engine smtbmc
