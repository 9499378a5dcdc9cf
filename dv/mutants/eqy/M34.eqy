[gold]
# Proved on the lookup stage with each set formed from its key, as the tap
# stage forms it, and every output registered, so that eqy does not cut the
# stage at its output nets. The harness holds the stage where a valid line
# holds a strip of another set, a state that the rcache_tag formal run shows
# unreachable. Every register is then matched, and each partition is proved
# for any state of the others. The extra way of the loop is the first way of
# the next set and never hits. Past the last set it reads line 16, which does
# not exist. The shifts that read it are mapped to gates first, so that the
# undefined bits they fill in are taken as 0, as the condition treats them in
# simulation, and not left free for the solver.
read_slang -I gold/rtl --dir-prefix gold/ gold/rtl/asg_rcache_tag.v ../dv/mutants/eqy/M34_tag.v --top M34_tag
hierarchy -top M34_tag
flatten
prep -top M34_tag
memory_map
opt_clean
techmap t:$shiftx
setundef -zero
splitnets
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[gate]
read_slang -I gate/rtl --dir-prefix gate/ gate/rtl/asg_rcache_tag.v ../dv/mutants/eqy/M34_tag.v --top M34_tag
hierarchy -top M34_tag
flatten
prep -top M34_tag
memory_map
opt_clean
techmap t:$shiftx
setundef -zero
splitnets
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[strategy sat]
use sat
depth 1
