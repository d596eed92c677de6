# The event counters, with the admit flag and its epoch left unmatched so that eqy unrolls both
# through reset instead of cutting them

[gold]
read_slang -DSYNTHESIS -I @GOLD@/rtl/include @GOLD@/rtl/pkg/dtx_pkg.sv @GOLD@/rtl/pkg/dtx_reg_pkg.sv @GOLD@/rtl/config/dtx_config_counters.sv --top dtx_config_counters
prep -top dtx_config_counters

[gate]
read_slang -DSYNTHESIS -I @GATE@/rtl/include @GATE@/rtl/pkg/dtx_pkg.sv @GATE@/rtl/pkg/dtx_reg_pkg.sv @GATE@/rtl/config/dtx_config_counters.sv --top dtx_config_counters
prep -top dtx_config_counters

[match *]
gold-nomatch admit_q
gold-nomatch admit_epoch_q
gate-nomatch admit_q
gate-nomatch admit_epoch_q

[strategy sat]
use sat
depth 3
