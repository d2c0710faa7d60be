// for runs with SYNTHESIS defined
-F ${RTL_DIR}/macros/macros.f
-F common.f
