[tasks]
arrays
meters

[options]
mode bmc
arrays: depth 14
meters: depth 13
multiclock off

[engines]
arrays: smtbmc bitwuzla
meters: smtbmc bitwuzla

[script]
arrays: read_slang -DFORMAL -G SCOPE=1 -G ENTRIES=4 -G METER_ENTRIES=4 -I rtl/include rtl/pkg/dtx_pkg.sv rtl/pkg/dtx_stateful_pkg.sv rtl/prim/dtx_ram_1r1w.sv rtl/stage/dtx_stateful_meter.sv rtl/stage/dtx_stateful.sv dtx_stateful_formal.sv --top dtx_stateful_formal
meters: read_slang -DFORMAL -G SCOPE=2 -G ENTRIES=4 -G METER_ENTRIES=2 -I rtl/include rtl/pkg/dtx_pkg.sv rtl/pkg/dtx_stateful_pkg.sv rtl/prim/dtx_ram_1r1w.sv rtl/stage/dtx_stateful_meter.sv rtl/stage/dtx_stateful.sv dtx_stateful_formal.sv --top dtx_stateful_formal
prep -top dtx_stateful_formal
memory_map
opt -fast
async2sync

[files]
rtl/include/dtx_assert.svh ../../rtl/include/dtx_assert.svh
rtl/pkg/dtx_pkg.sv ../../rtl/pkg/dtx_pkg.sv
rtl/pkg/dtx_stateful_pkg.sv ../../rtl/pkg/dtx_stateful_pkg.sv
rtl/prim/dtx_ram_1r1w.sv ../../rtl/prim/dtx_ram_1r1w.sv
rtl/stage/dtx_stateful_meter.sv ../../rtl/stage/dtx_stateful_meter.sv
rtl/stage/dtx_stateful.sv ../../rtl/stage/dtx_stateful.sv
dtx_stateful_formal.sv
