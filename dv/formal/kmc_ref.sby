[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 8
cover: mode cover
cover: vcd off
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -I. --top kmc_ref_formal kmc_defs.vh kmc_ref.v kmc_ref_prop.sv kmc_ref_formal.sv
cover: read_slang -DFORMAL -DCOVER -I. --top kmc_ref_formal kmc_defs.vh kmc_ref.v kmc_ref_prop.sv kmc_ref_formal.sv
prep -top kmc_ref_formal

[files]
rtl/kmc_defs.vh
rtl/kmc_ref.v
dv/formal/kmc_ref_prop.sv
dv/tb/kmc_ref_outputs.svh
dv/formal/kmc_ref_formal.sv
