[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang --unroll-limit=1000000 -I . --top mutant20 kmc_axi_port_fifo.v kmc_axi_port_wbuf.v kmc_axi_port_wbuf_mutant.v mutant20.sv
prep -top mutant20

[files]
src/kmc_defs.vh
src/kmc_axi_port_fifo.v
src/kmc_axi_port_wbuf.v
src/kmc_axi_port_wbuf_mutant.v
src/mutant20.sv
src/power_up.svh
src/same_state.svh
