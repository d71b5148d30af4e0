[gold]
read_slang --unroll-limit=1000000 -I gold --top kmc_arb gold/kmc_arb.v equiv/mutant14_observe.sv

[gate]
read_slang --unroll-limit=1000000 -I gate --top kmc_arb gate/kmc_arb.v equiv/mutant14_observe.sv

# The command queue takes the granted request of a channel only with its
# grant valid, so the raw port is replaced by what the observer passes on.
[script]
select -assert-count 1 w:observe.request_seen
expose w:observe.request_seen
delete -port w:grant_req
prep -top kmc_arb
select -assert-count 1 w:grant_req_reg

# The request register differs in the cycle after a reset edge, so it is
# left unpaired, and the grant valid logic is drawn into its partitions.
[match kmc_arb]
gate-nomatch grant_req_reg,grant_req,observe.request
gate-nomatch grant_valid_reg,observe.valid

# The bit slices of every net are proved as one partition
[partition kmc_arb]
merge * \1
amend grant_valid

# A wide partition that sat does not close in a few seconds goes to sby
[strategy sat]
use sat
depth 2
timeout 5

[strategy sby]
use sby
depth 2
engine smtbmc boolector
