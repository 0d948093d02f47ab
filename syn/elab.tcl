# Elaboration check of the whole design
yosys read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib
yosys read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x256.lib
yosys read_slang -D SYNTHESIS -f rtl/fhd.f --top fhd_top
yosys hierarchy -check -top fhd_top
yosys proc
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys stat
