# Induction step at one macro size with pad bits: 130 bits by 32 words, so
# three fakeregfile_32x46 columns and eight pad bits in the last one. The mutant
# writes ones into the pad bits in place of zeros. The pad bits of the macro
# contents then differ between the copies, but they feed only themselves and
# pad bits of the read data, which are dropped before rdata. We leave them out
# of the matching (blacklist), so the induction must show every other net
# equal, rdata included, with the pad contents free.
read_slang -Irtl/include -D EMP_ASAP7_MACROS -G WIDTH=130 -G DEPTH=32 -G ADDR_W=5 --top emp_ram_1r1w rtl/common/emp_ram_1r1w.v syn/models/fakeregfile_32x46.v syn/models/fakeregfile_64x64.v syn/models/fakeregfile_128x64.v
rename emp_ram_1r1w gold
read_slang -Irtl/include -D EMP_ASAP7_MACROS -G WIDTH=130 -G DEPTH=32 -G ADDR_W=5 --top emp_ram_1r1w gate.v syn/models/fakeregfile_32x46.v syn/models/fakeregfile_64x64.v syn/models/fakeregfile_128x64.v
rename emp_ram_1r1w gate
proc
flatten gold gate
memory_map
splitnets
splitcells
opt_clean -purge
equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
