// Carrizozo-DIR, minimum build: no AMO unit, no I/O port, no fault-tolerant
// routing
+define+CZ_NO_AMO
+define+CZ_NO_IOP
+define+CZ_NO_FT
-f rtl/cz_fabric.f
