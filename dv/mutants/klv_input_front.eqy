# Equivalence of a surviving klv_input_front mutant: the clean tree is gold/, the mutant copy gate/
#
# slang rejects a constant index past the end of an array, which is what a loop or generate
# bound moved by one gives. We let it warn instead, so that the write is dropped as the
# language says and eqy decides whether anything else changed.
[gold]
read_slang -Wno-error=index-oob --top klv_input_front gold/rtl/klv_pkg.sv gold/rtl/klv_rr_arbiter.sv gold/rtl/klv_input_front_credit.sv gold/rtl/klv_input_front.sv
prep -top klv_input_front

[gate]
read_slang -Wno-error=index-oob --top klv_input_front gate/rtl/klv_pkg.sv gate/rtl/klv_rr_arbiter.sv gate/rtl/klv_input_front_credit.sv gate/rtl/klv_input_front.sv
prep -top klv_input_front

# The wide data buses in one partition instead of one per bit
[partition *]
merge front_buffer_flit link_header
merge front_buffer_flit front_route_header_s2

[strategy induction]
use sat
depth 5
