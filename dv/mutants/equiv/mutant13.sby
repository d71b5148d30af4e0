[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
# miter: read_slang --unroll-limit=1000000 -I . --top mutant13 kmc_cmdq_hit.v kmc_cmdq_age.v kmc_cmdq_rd_cam.v kmc_cmdq_wr_cam.v kmc_cmdq_count.v kmc_cmdq.v kmc_cmdq_mutant.v mutant13.sv
read_rtlil shared.il
prep -top mutant13

[files]
src/shared.il
