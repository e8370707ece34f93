# The full proof took 281 to 464 seconds beside a CI run's tests, and
# more than the usual limit when other proofs held the cores longer
# time-out: 1200
[options]
mode prove

[engines]
abc pdr

[script]
exec -expect-return 0 -- sed -i -e "s/FLOW_ROW_W = 2;/FLOW_ROW_W = 1;/" -e "s/FLOW_FINGERPRINT_W = 13;/FLOW_FINGERPRINT_W = 1;/" mgd_pkg.sv
exec -expect-return 0 -- grep -q "FLOW_FINGERPRINT_W = 1;" mgd_pkg.sv
exec -expect-return 0 -- grep -q "FLOW_ROW_W = 1;" mgd_pkg.sv
exec -expect-return 0 -- sed -i -e "s/RETURN_SLOTS = 64;/RETURN_SLOTS = 4;/" mgd_flow_pkg.sv
exec -expect-return 0 -- grep -q "RETURN_SLOTS = 4;" mgd_flow_pkg.sv
read_slang -D MGD_FLOW_TINY mgd_pkg.sv mgd_flow_pkg.sv mgd_ram_1r1w.sv mgd_flow_returns.sv returns_formal.sv --top returns_formal
prep -top returns_formal
# Drop the slot RAM's data bits that no property reads, which the flow
# below would keep as latches
flatten
memory_map -formal
opt -full

[files]
rtl/mgd_pkg.sv
rtl/flow/mgd_flow_pkg.sv
rtl/common/mgd_ram_1r1w.sv
rtl/flow/mgd_flow_returns.sv
dv/formal/returns_formal.sv
