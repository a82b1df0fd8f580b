-f rtl/cln_common.f
-f rtl/cln_units.f
