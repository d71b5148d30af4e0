[gold]
read_slang --unroll-limit=1000000 -I gold --top kmc_bank_slots gold/kmc_bank_slots.v equiv/mutant6_observe.sv

[gate]
read_slang --unroll-limit=1000000 -I gate --top kmc_bank_slots gate/kmc_bank_slots.v equiv/mutant6_observe.sv

# The PHY reads the MR address of a slot only with an MRW or MRR in it, so the
# raw port is replaced by the field that the bound observer passes on.
[script]
select -assert-count 1 w:observe.mra_seen
expose w:observe.mra_seen
delete -port w:phy_cmd_mra
prep -top kmc_bank_slots
select -assert-count 1 w:phy_mra_reg

# The MR address register differs in the cycle after a reset edge, so it is left
# unpaired, and the slot valid logic is drawn into its partition.
[match kmc_bank_slots]
gate-nomatch phy_mra_reg,phy_cmd_mra,observe.mra
gate-nomatch phy_valid_reg,observe.valid

# The bit slices of every net are proved as one partition
[partition kmc_bank_slots]
merge * \1
amend phy_cmd_valid

# A wide partition that sat does not close in a few seconds goes to sby
[strategy sat]
use sat
depth 2
timeout 5

[strategy sby]
use sby
depth 2
engine smtbmc boolector
