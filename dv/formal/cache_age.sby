# Two passes of the aging sweep need 28 cycles, which took 175 seconds
# alone and may take more than the usual limit under the load of a CI run
# time-out: 1200
[options]
mode bmc
depth 28

[engines]
abc bmc3

[script]
exec -expect-return 0 -- sed -i -e "s/FLOW_RECORD_W = 10;/FLOW_RECORD_W = 3;/" -e "s/FLOW_SET_W = 6;/FLOW_SET_W = 1;/" -e "s/BANKS = 8;/BANKS = 2;/" -e "s/BANK_CELLS = 1024;/BANK_CELLS = 2;/" -e "s/FLOW_MISSES = 32;/FLOW_MISSES = 2;/" mgd_pkg.sv
exec -expect-return 0 -- grep -q "FLOW_SET_W = 1;" mgd_pkg.sv
exec -expect-return 0 -- sed -i -e "s/AGE_STEP_CYCLES = 4;/AGE_STEP_CYCLES = 2;/" mgd_flow_pkg.sv
exec -expect-return 0 -- grep -q "AGE_STEP_CYCLES = 2;" mgd_flow_pkg.sv
read_slang -D MGD_FLOW_TINY mgd_pkg.sv mgd_flow_pkg.sv mgd_ram_1r1w.sv mgd_flow_tags.sv mgd_flow_entries.sv mgd_flow_age.sv mgd_flow_park.sv mgd_flow_c1.sv mgd_flow_c0.sv mgd_flow_cache.sv cache_formal.sv --top cache_formal
prep -top cache_formal

[files]
rtl/mgd_pkg.sv
rtl/flow/mgd_flow_pkg.sv
rtl/common/mgd_ram_1r1w.sv
rtl/flow/mgd_flow_tags.sv
rtl/flow/mgd_flow_entries.sv
rtl/flow/mgd_flow_age.sv
rtl/flow/mgd_flow_park.sv
rtl/flow/mgd_flow_returns.sv
rtl/flow/mgd_flow_c1.sv
rtl/flow/mgd_flow_c0.sv
rtl/flow/mgd_flow_cache.sv
dv/formal/cache_formal.sv
