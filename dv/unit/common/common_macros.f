// As common.f, plus the SRAM macro models, for runs with +define+SYNTHESIS.
-F ${RTL_DIR}/macros/macros.f
-F common.f
