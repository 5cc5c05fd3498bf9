# MSHR file and AXI read master

[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
# Read the list that the make target flattens beside the work folder
read_slang -D LVF_FORMAL --top lvf_mshr_formal -f ../../files.f
prep -top lvf_mshr_formal

# Count the properties, so that a lost define or bind cannot pass an empty
# proof and an added assumption is seen
prove: select -assert-count 7 t:$check r:FLAVOR=assert %i
prove: select -assert-count 3 t:$check r:FLAVOR=assume %i
cover: select -assert-count 4 t:$check r:FLAVOR=cover %i
