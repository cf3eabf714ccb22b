# Reduced router from its configured idle state, so the bound reaches the pins: four senders to depth 15, ports 0 and 3 alone to depth 17 (bounded)

[tasks]
bmc bounded
bmc_two bounded two
cover two

[options]
bounded: mode bmc
bmc: depth 15
bmc_two: depth 17
cover: mode cover
cover: depth 18

[engines]
bounded: abc bmc3
cover: smtbmc yices

# The first 12 cycles are simulated with the partners quiet, which takes the
# router through reset and the role write, and the end state becomes the
# initial state of the check. Unreset data flops stay free. The cover task
# uses the two-sender harness because it is much cheaper to unroll.
[script]
~two: read_slang -D FORMAL -D KLV_SMALL --top klv_formal_router -G COVER_PINS=1 -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_router.sv
two: read_slang -D FORMAL -D KLV_SMALL --top klv_formal_router -G COVER_PINS=1 -G SENDERS=4'b1001 -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_router.sv
prep -top klv_formal_router
async2sync
chformal -lower
connect -set send_request 0
connect -set track_first 0
connect -set track_second 0
connect -set down_grant 0
connect -set down_free 0
sim -clock clk -resetn rst_n -rstlen 1 -n 12 -w
connect -unset send_request
connect -unset track_first
connect -unset track_second
connect -unset down_grant
connect -unset down_free

[files]
rtl ../../rtl
../klv_formal_reset.sv
../klv_formal_router.sv
