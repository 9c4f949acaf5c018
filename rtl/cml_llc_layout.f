+define+CML_LAYOUT_BUILD
-f rtl/cml_llc.f
