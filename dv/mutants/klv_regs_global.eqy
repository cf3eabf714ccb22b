# Equivalence of a surviving klv_regs_global mutant: the clean tree is gold/, the mutant copy gate/
#
# slang rejects a constant index past the end of an array, which is what a loop bound moved
# by one gives. We let it warn instead, so that the write is dropped as the language says
# and eqy decides whether anything else changed.
[gold]
read_slang -Wno-error=index-oob --top klv_regs_global gold/rtl/klv_pkg.sv gold/rtl/klv_regs_global.sv
prep -top klv_regs_global

[gate]
read_slang -Wno-error=index-oob --top klv_regs_global gate/rtl/klv_pkg.sv gate/rtl/klv_regs_global.sv
prep -top klv_regs_global

[strategy induction]
use sat
depth 5
