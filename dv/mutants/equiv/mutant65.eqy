[gold]
read_slang --unroll-limit=1000000 -I gold --top kmc_cmdq_count gold/kmc_cmdq_count.v

[gate]
read_slang --unroll-limit=1000000 -I gate --top kmc_cmdq_count gate/kmc_cmdq_count.v

[script]
prep -top kmc_cmdq_count
select -assert-count 1 w:rd_count_reg

# The bit slices of every net are proved as one partition
[partition *]
merge * \1

# A wide partition that sat does not close in a few seconds goes to sby
[strategy sat]
use sat
depth 2
timeout 5

[strategy sby]
use sby
depth 2
engine smtbmc boolector
