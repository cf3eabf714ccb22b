# Elaboration check: read the whole design and report latches, loops, undriven and multiply driven nets
yosys -import

set build $::env(KLV_BUILD)
set top $::env(KLV_TOP)
set defines {}
if {$build eq "small"} {
  set defines {-D KLV_SMALL}
}

read_slang {*}$defines --ignore-assertions --top $top -f rtl/klv_router.f
hierarchy -check -top $top
yosys proc
opt_clean

# Intended storage is flops and RAMs only
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
check -assert
stat
log "ELAB result: clean"
