# Equivalence of a surviving klv_output_alloc mutant: the clean tree is gold/, the mutant copy gate/
#
# slang rejects a constant index past the end of an array, which is what a loop bound moved by
# one gives. We let it warn instead, so that the write is dropped as the language says and eqy
# decides whether anything else changed.
[gold]
read_slang -Wno-error=index-oob --top klv_output_alloc gold/rtl/klv_pkg.sv gold/rtl/klv_rr_arbiter.sv gold/rtl/klv_prio_arbiter.sv gold/rtl/klv_escalation_check.sv gold/rtl/klv_share_deficits.sv gold/rtl/klv_queued_deficits.sv gold/rtl/klv_output_alloc.sv
prep -top klv_output_alloc

[gate]
read_slang -Wno-error=index-oob --top klv_output_alloc gate/rtl/klv_pkg.sv gate/rtl/klv_rr_arbiter.sv gate/rtl/klv_prio_arbiter.sv gate/rtl/klv_escalation_check.sv gate/rtl/klv_share_deficits.sv gate/rtl/klv_queued_deficits.sv gate/rtl/klv_output_alloc.sv
prep -top klv_output_alloc

[strategy induction]
use sat
depth 5
