[gold]
# Submodules are the same on both sides, so they stay boxed and eqy compares their inputs.
read_slang -D ASG_BEHAVIOURAL_RAM -I gold/rtl --dir-prefix gold/ -f gold/rtl/asg.f --top asg_sgm_rpath --keep-hierarchy
hierarchy -top asg_sgm_rpath
blackbox *$*
prep -top asg_sgm_rpath

[gate]
read_slang -D ASG_BEHAVIOURAL_RAM -I gate/rtl --dir-prefix gate/ -f gate/rtl/asg.f --top asg_sgm_rpath --keep-hierarchy
hierarchy -top asg_sgm_rpath
blackbox *$*
prep -top asg_sgm_rpath

# Only the entries a*CANDS+c of cand_le with a below c are read, so the other
# entries take part in no match.
[match asg_sgm_rpath]
gold-nomatch cand_le
gate-nomatch cand_le

[strategy sat]
use sat
depth 2
