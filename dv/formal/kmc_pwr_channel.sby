[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: vcd off
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. --top kmc_pwr_channel_formal kmc_defs.vh kmc_pwr_channel.v kmc_pwr_channel_prop.sv kmc_pwr_channel_formal.sv
prep -top kmc_pwr_channel_formal

[files]
rtl/kmc_defs.vh
rtl/kmc_pwr_channel.v
dv/formal/kmc_pwr_channel_prop.sv
dv/formal/kmc_pwr_channel_formal.sv
