+define+CLN_NO_PROTEIN
-f rtl/cln.f
