# Base case of proof.ys, as deep as its step. Both copies start from the same
# zeroed contents, because the wrapper has no reset. The unknown read data of
# the macro model after a write is taken as zero in both copies, so that the
# copies agree on it.
[options]
mode bmc
depth 2

[engines]
smtbmc yices

[script]
read_slang -Iinc -D EMP_ASAP7_MACROS -G WIDTH=130 -G DEPTH=32 -G ADDR_W=5 --top emp_ram_1rw emp_ram_1rw.v fakeram_32x46.v fakeram7_64x256.v fakeram7_256x256.v
rename emp_ram_1rw gold
read_slang -Iinc -D EMP_ASAP7_MACROS -G WIDTH=130 -G DEPTH=32 -G ADDR_W=5 --top emp_ram_1rw gate.v fakeram_32x46.v fakeram7_64x256.v fakeram7_256x256.v
rename emp_ram_1rw gate
proc
flatten gold gate
memory_map
setundef -zero
splitnets
splitcells
opt_clean -purge
equiv_make -make_assert -blacklist blacklist gold gate equiv
hierarchy -top equiv
flatten
setundef -undriven -anyseq
setundef -zero -init
opt_clean

[files]
inc/emp_defs.vh rtl/include/emp_defs.vh
rtl/common/emp_ram_1rw.v
syn/models/fakeram_32x46.v
syn/models/fakeram7_64x256.v
syn/models/fakeram7_256x256.v
gate.v
blacklist
