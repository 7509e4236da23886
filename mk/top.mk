# Top level

LINT_TOPS += kn_top:$(RTL_DIR)/kn_top.f
ELAB_TOPS += kn_top:$(RTL_DIR)/kn_top.f
