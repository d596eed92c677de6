# The action engine, compared at stateful_operand_o only, because the faulty block drives nothing
# else. Every flop and memory read register becomes a free input, which leaves the combinational
# operand cone. The select stops the proof if a flop comes to drive the port directly, because the
# cut would then compare nothing.

[gold]
read_slang -DSYNTHESIS -I @GOLD@/rtl/include @GOLD@/rtl/pkg/dtx_pkg.sv @GOLD@/rtl/pkg/dtx_stateful_pkg.sv @GOLD@/rtl/prim/dtx_ram_1p.sv @GOLD@/rtl/stage/dtx_action_alu.sv @GOLD@/rtl/stage/dtx_action_engine.sv --top dtx_action_engine
prep -top dtx_action_engine
select -assert-none dtx_action_engine/w:stateful_operand_o %ci1 dtx_action_engine/t:$*dff* %i
async2sync
memory_nordff
expose -evert-dff
cd dtx_action_engine
delete -port o:* o:stateful_operand_o %d
cd
opt_clean -purge

[gate]
read_slang -DSYNTHESIS -I @GATE@/rtl/include @GATE@/rtl/pkg/dtx_pkg.sv @GATE@/rtl/pkg/dtx_stateful_pkg.sv @GATE@/rtl/prim/dtx_ram_1p.sv @GATE@/rtl/stage/dtx_action_alu.sv @GATE@/rtl/stage/dtx_action_engine.sv --top dtx_action_engine
prep -top dtx_action_engine
select -assert-none dtx_action_engine/w:stateful_operand_o %ci1 dtx_action_engine/t:$*dff* %i
async2sync
memory_nordff
expose -evert-dff
cd dtx_action_engine
delete -port o:* o:stateful_operand_o %d
cd
opt_clean -purge

# Prove the whole module as one partition
[partition *]
merge *

[strategy sat]
use sat
depth 2
