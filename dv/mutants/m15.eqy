[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/pkg/lth_pkg.sv @ROOT@/rtl/icache/lth_icache_pkg.sv @ROOT@/rtl/icache/lth_icache_inv_probe.sv --top lth_icache_inv_probe
prep -top lth_icache_inv_probe

[gate]
read_slang -D SYNTHESIS @ROOT@/rtl/pkg/lth_pkg.sv @ROOT@/rtl/icache/lth_icache_pkg.sv @GATE@ --top lth_icache_inv_probe
prep -top lth_icache_inv_probe

[strategy sat]
use sat
depth 10
