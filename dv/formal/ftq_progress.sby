# FTQ progress at eight entries

[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
# Read the list that the make target flattens beside the work folder. The
# cover task adds the cover points of the checker.
prove: read_slang -D LVF_FORMAL -G ENTRIES=8 --top lvf_ftq_formal -f ../../files.f
cover: read_slang -D LVF_FORMAL -D LVF_FORMAL_COVER -G ENTRIES=8 --top lvf_ftq_formal -f ../../files.f
prep -top lvf_ftq_formal

# Count the properties, so that a lost define or bind cannot pass an empty
# proof and an added assumption is seen
select -assert-count 2 t:$check r:FLAVOR=assert %i a:src=*lvf_ftq_progress_checker.sv* %i
prove: select -assert-count 20 t:$check r:FLAVOR=assert %i a:src=*lvf_ftq_checker.sv* %i
prove: select -assert-count 1 t:$check r:FLAVOR=assert %i a:src=*lvf_ftq_control_checker.sv* %i
prove: select -assert-count 6 t:$check r:FLAVOR=assume %i

# Take the pointer and commit rules as assumptions, because ftq_prove proves
# them under the same assumptions
prove: chformal -assert2assume t:$check a:src=*lvf_ftq_checker.sv* %i
prove: chformal -assert2assume t:$check a:src=*lvf_ftq_control_checker.sv* %i
prove: select -assert-count 2 t:$check r:FLAVOR=assert %i
prove: select -assert-count 27 t:$check r:FLAVOR=assume %i
cover: select -assert-count 4 t:$check r:FLAVOR=cover %i
