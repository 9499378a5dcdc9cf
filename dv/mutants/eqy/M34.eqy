[gold]
# Proved on the lookup stage with each set formed from its key, as the tap
# stage forms it, and every output registered, so that eqy does not cut the
# stage at its output nets. Both sides start from reset. The valid bits and the
# three key bits that give the set (column bits 1:0, band bit 0) are left
# unmatched, so PDR must show that a line only ever holds a strip of its own
# set. The extra way of the loop is then the first way of the next set and
# never hits. Past the last set it reads line 16, which does not exist, so
# undefined bits are taken as 0, as the condition treats them in simulation.
read_slang -I gold/rtl --dir-prefix gold/ gold/rtl/asg_rcache_tag.v ../dv/mutants/eqy/M34_tag.v --top M34_tag --keep-hierarchy
hierarchy -top M34_tag
flatten
setattr -set init 16'b0 w:u_tag.valid_reg
prep -top M34_tag
memory_map
opt_clean
setundef -zero
splitnets
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[gate]
read_slang -I gate/rtl --dir-prefix gate/ gate/rtl/asg_rcache_tag.v ../dv/mutants/eqy/M34_tag.v --top M34_tag --keep-hierarchy
hierarchy -top M34_tag
flatten
setattr -set init 16'b0 w:u_tag.valid_reg
prep -top M34_tag
memory_map
opt_clean
setundef -zero
splitnets
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[match M34_tag]
gold-nomatch /u_tag\.valid_reg\[\d+\]/
gate-nomatch /u_tag\.valid_reg\[\d+\]/
gold-nomatch /u_tag\.key_reg\[\d+\]\[(0|9|10)\]/
gate-nomatch /u_tag\.key_reg\[\d+\]\[(0|9|10)\]/

[strategy pdr]
use sby
engine abc pdr
