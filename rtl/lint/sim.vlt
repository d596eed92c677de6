`verilator_config

// Share one simulation class among the parser contexts to shorten builds
no_inline -module "dtx_parse_context"

// Share one simulation class among the parse engines to shorten builds
no_inline -module "dtx_parse_engine"

// Share one simulation class among the stages of one feature set to shorten builds
no_inline -module "dtx_stage"

// Share one simulation class among the action engines of every stage to shorten builds
no_inline -module "dtx_action_engine"

// Share one simulation class per width among the 112 container ALUs of a stage to shorten builds
no_inline -module "dtx_action_alu"

// Share one simulation class among the exact tables of every stage to shorten builds
no_inline -module "dtx_exact_match"

// Share one simulation class among the insertion engines of every stage to shorten builds
no_inline -module "dtx_exact_insert"

// Share one simulation class among the hash units of every stage to shorten builds
no_inline -module "dtx_stage_hash"

// Share one simulation class among the key crossbars of every stage to shorten builds
no_inline -module "dtx_key_xbar"

// Share one simulation class among the stateful memories of every stage to shorten builds
no_inline -module "dtx_stateful"
