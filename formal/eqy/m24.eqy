# The action engine, compared at stateful_operand_o only, because the faulty block drives nothing
# else. Removing the other output ports leaves the operand cone.

[gold]
read_slang -DSYNTHESIS -I @GOLD@/rtl/include @GOLD@/rtl/pkg/dtx_pkg.sv @GOLD@/rtl/pkg/dtx_stateful_pkg.sv @GOLD@/rtl/prim/dtx_ram_1p.sv @GOLD@/rtl/stage/dtx_action_alu.sv @GOLD@/rtl/stage/dtx_action_engine.sv --top dtx_action_engine
prep -top dtx_action_engine
delete -port dtx_action_engine/slot_o dtx_action_engine/stateful_op_o
opt_clean

[gate]
read_slang -DSYNTHESIS -I @GATE@/rtl/include @GATE@/rtl/pkg/dtx_pkg.sv @GATE@/rtl/pkg/dtx_stateful_pkg.sv @GATE@/rtl/prim/dtx_ram_1p.sv @GATE@/rtl/stage/dtx_action_alu.sv @GATE@/rtl/stage/dtx_action_engine.sv --top dtx_action_engine
prep -top dtx_action_engine
delete -port dtx_action_engine/slot_o dtx_action_engine/stateful_op_o
opt_clean

# Prove the whole module as one partition
[partition *]
merge *

[strategy sat]
use sat
depth 2
