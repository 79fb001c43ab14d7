# abt_fifo at depths 3, 4 and 8, unbounded. The cover task reaches the
# tracked item leaving a full FIFO.
[tasks]
prove : default
cover : default

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read -formal abt_fifo.v fifo_formal.sv
prep -top fifo_formal

[files]
abt_fifo.v rtl/abt_fifo.v
fifo_formal.sv formal/fifo/fifo_formal.sv
