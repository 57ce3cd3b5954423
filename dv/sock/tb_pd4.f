+define+CZ_TB_SOCK_DIR_SETS=4
-f dv/sock/tb.f
