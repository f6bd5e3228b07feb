+define+CRX_TWIN
-f dv/flists/crx_top.f
