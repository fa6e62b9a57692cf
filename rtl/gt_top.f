-F common.f
-F macros/macros.f
