+incdir+rtl/include
+define+EMP_ASAP7_MACROS
rtl/common/emp_ram_1rw.v
rtl/common/emp_ram_1r1w.v
syn/models/fakeram_32x46.v
syn/models/fakeram7_64x256.v
syn/models/fakeram7_256x256.v
syn/models/fakeregfile_32x46.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_128x64.v
dv/unit/rammap/rammap_1r1w_check.sv
dv/unit/rammap/rammap_1rw_check.sv
dv/unit/rammap/tb_rammap.sv
