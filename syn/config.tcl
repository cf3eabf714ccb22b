# Synthesis and timing setup: ASAP7 of OpenROAD-flow-scripts, slow corner (SS), RVT cells

set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM

# Clock in picoseconds, the ASAP7 Liberty unit
set clock_period_ps 2222

# Standard cells, slow corner
set dff_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $dff_lib]

# RAM macros the wrappers can instantiate under KLV_ASAP7_MACROS
set macro_names {
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
  fakeram7_64x21 fakeram7_256x32 fakeram7_2048x39 fakeram7_256x256
}
set macro_libs {}
foreach macro $macro_names {
  lappend macro_libs $lib_dir/$macro.lib
}

# Same exclusions as the platform
set dont_use_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set tiehi_cell {TIEHIx1_ASAP7_75t_R H}
set tielo_cell {TIELOx1_ASAP7_75t_R L}
set driver_cell BUFx2_ASAP7_75t_R
set output_load_ff 3.898

# Units kept as their own modules inside the tile, so each gets its own figures
set tile_units {
  klv_input_front klv_route_unit klv_input_buffer klv_rowbus_arbiter klv_input_port
  klv_vc_buffer klv_subswitch_alloc klv_crossbar klv_tile_switch
  klv_output_alloc klv_output_port klv_tile_output
}
