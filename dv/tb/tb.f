-F ../../rtl/gob.f
-F ../../rtl/gob_chk.f
-F files.f
