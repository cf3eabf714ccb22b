# Equivalence of a surviving klv_fault_ctrl mutant: the clean tree is gold/, the mutant copy gate/
[gold]
read_slang --top klv_fault_ctrl gold/rtl/klv_pkg.sv gold/rtl/klv_fault_ctrl.sv
prep -top klv_fault_ctrl

[gate]
read_slang --top klv_fault_ctrl gate/rtl/klv_pkg.sv gate/rtl/klv_fault_ctrl.sv
prep -top klv_fault_ctrl

# The settle counter may count another way and still settle in the same cycle, so it is
# left unmatched and only what it drives is compared
[match *]
gold-nomatch settle_q
gate-nomatch settle_q

[strategy pdr]
use sby
engine abc pdr
