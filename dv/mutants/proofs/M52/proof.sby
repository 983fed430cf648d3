# Base case of proof.ys, as deep as its step. Both copies start from the same
# zeroed contents, because the wrapper has no reset.
[options]
mode bmc
depth 2

[engines]
smtbmc yices

[script]
read_slang -Iinc -D EMP_ASAP7_MACROS -G WIDTH=130 -G DEPTH=32 -G ADDR_W=5 --top emp_ram_1r1w emp_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v
rename emp_ram_1r1w gold
read_slang -Iinc -D EMP_ASAP7_MACROS -G WIDTH=130 -G DEPTH=32 -G ADDR_W=5 --top emp_ram_1r1w gate.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v
rename emp_ram_1r1w gate
proc
flatten gold gate
memory_map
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
rtl/common/emp_ram_1r1w.v
syn/models/fakeregfile_32x46.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_128x64.v
gate.v
blacklist
