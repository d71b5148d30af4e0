[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
# miter: read_slang --unroll-limit=1000000 -I . --top mutant20 kmc_fifo_ptr.v kmc_axi_port_fifo.v kmc_axi_port_wbuf.v kmc_axi_port_wbuf_mutant.v mutant20.sv
read_rtlil shared.il
prep -top mutant20

[files]
src/shared.il
