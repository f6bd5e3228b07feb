-f dv/flists/crx_system.f
