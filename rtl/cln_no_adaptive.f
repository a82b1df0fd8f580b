+define+CLN_NO_ADAPTIVE
-f rtl/cln.f
