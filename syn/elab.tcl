# Elaboration check of one build

# Take the top module and further read_slang arguments from the Makefile
set top $::env(FHD_ELAB_TOP)
set extra [expr {[info exists ::env(FHD_ELAB_ARGS)] ? $::env(FHD_ELAB_ARGS) : ""}]

# Read the macros and the design
yosys read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib
yosys read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x256.lib
yosys read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_32x46.lib
yosys read_slang -D SYNTHESIS --keep-hierarchy -f rtl/fhd.f {*}$extra --top $top
yosys hierarchy -check -top $top

# Reject two drivers of one net across module ports, as hierarchical synthesis sees them
yosys proc
yosys opt_clean
yosys check -assert

# Reject latches, loops, undriven and multiply driven nets
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys stat
