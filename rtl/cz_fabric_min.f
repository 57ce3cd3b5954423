// Carrizozo-DIR, minimum build: no AMO unit, no I/O port, no fault-tolerant
// routing, no multi-socket bridge
+define+CZ_NO_AMO
+define+CZ_NO_IOP
+define+CZ_NO_FT
+define+CZ_NO_SOCK
-f rtl/cz_fabric.f
