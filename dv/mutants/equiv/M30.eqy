# M30 against the original dy_rdo_load of the large lane, 10-bit build. The
# row transform is the same module on both sides and is kept as a black box,
# so its inputs are compared.

[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_rdo_load -G MaxLog2n=5 @GOLD@/rtl/pkg/dy_pkg.sv @GOLD@/rtl/rdo/dy_rdo_pkg.sv @GOLD@/rtl/rdo/dy_rdo_load.sv @GOLD@/rtl/rdo/dy_rdo_xform.sv
blackbox dy_rdo_xform*
prep -top dy_rdo_load

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_rdo_load -G MaxLog2n=5 @GATE@/rtl/pkg/dy_pkg.sv @GATE@/rtl/rdo/dy_rdo_pkg.sv @GATE@/rtl/rdo/dy_rdo_load.sv @GATE@/rtl/rdo/dy_rdo_xform.sv
blackbox dy_rdo_xform*
prep -top dy_rdo_load

[strategy sat]
use sat
depth 5
