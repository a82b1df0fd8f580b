+define+CLN_NO_TRACEBACK
-f rtl/cln.f
