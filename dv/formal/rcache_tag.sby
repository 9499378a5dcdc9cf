[tasks]
prove

[options]
mode prove
depth 2
multiclock off
timeout 1200

[engines]
smtbmc yices

[script]
prove: read_slang --top asg_rcache_tag -G COL_W=5 -G BAND_W=9 asg_rcache_tag.v rcache_tag.sv
prep -top asg_rcache_tag

[files]
rtl/asg_rcache_tag.v
dv/formal/rcache_tag.sv
