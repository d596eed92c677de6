# The compaction network at two slots, so that some grid bytes lie past the header limit

[gold]
read_slang -DSYNTHESIS -I @GOLD@/rtl/include @GOLD@/rtl/pkg/dtx_pkg.sv @GOLD@/rtl/deparser/dtx_emit_shift.sv @GOLD@/rtl/deparser/dtx_emit_compact.sv --top dtx_emit_compact -G NUM_SLOTS=2 -G OUT_BYTES=6
prep -top dtx_emit_compact

[gate]
read_slang -DSYNTHESIS -I @GATE@/rtl/include @GATE@/rtl/pkg/dtx_pkg.sv @GATE@/rtl/deparser/dtx_emit_shift.sv @GATE@/rtl/deparser/dtx_emit_compact.sv --top dtx_emit_compact -G NUM_SLOTS=2 -G OUT_BYTES=6
prep -top dtx_emit_compact

# Prove the whole module as one partition
[partition *]
merge *

[strategy sat]
use sat
depth 2
