+define+AME_REDUCED
-f rtl/ame_default.f
