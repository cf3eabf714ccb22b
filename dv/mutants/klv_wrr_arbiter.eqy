# Equivalence of a surviving klv_wrr_arbiter mutant: the clean tree is gold/, the mutant copy gate/
#
# slang rejects a constant index past the end of an array, which is what a loop bound moved by
# one gives. We let it warn instead, so that the write is dropped as the language says and eqy
# decides whether anything else changed.
[gold]
read_slang -Wno-error=index-oob --top klv_wrr_arbiter gold/rtl/klv_pkg.sv gold/rtl/klv_rr_arbiter.sv gold/rtl/klv_wrr_arbiter.sv
prep -top klv_wrr_arbiter

[gate]
read_slang -Wno-error=index-oob --top klv_wrr_arbiter gate/rtl/klv_pkg.sv gate/rtl/klv_rr_arbiter.sv gate/rtl/klv_wrr_arbiter.sv
prep -top klv_wrr_arbiter

[strategy induction]
use sat
depth 5
