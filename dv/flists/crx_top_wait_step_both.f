-f dv/flists/crx_top.f
