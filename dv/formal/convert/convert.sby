[tasks]
stage1
stage2_side
stage2_a3
stage2_a4
stage2_a5
stage3
stage4
stage5
stage6
stage7_side
stage7_x1
stage7_x2
stage7_x3
stage7_x4
stage7_x5
stage8
stage9

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
stage1: read_slang --single-unit -D PROVE_STAGE=1 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage2_side: read_slang --single-unit -D PROVE_STAGE=2 -D PROVE_PART=9 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage2_a3: read_slang --single-unit -D PROVE_STAGE=2 -D PROVE_PART=3 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage2_a4: read_slang --single-unit -D PROVE_STAGE=2 -D PROVE_PART=4 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage2_a5: read_slang --single-unit -D PROVE_STAGE=2 -D PROVE_PART=5 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage3: read_slang --single-unit -D PROVE_STAGE=3 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage4: read_slang --single-unit -D PROVE_STAGE=4 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage5: read_slang --single-unit -D PROVE_STAGE=5 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage6: read_slang --single-unit -D PROVE_STAGE=6 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage7_side: read_slang --single-unit -D PROVE_STAGE=7 -D PROVE_PART=9 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage7_x1: read_slang --single-unit -D PROVE_STAGE=7 -D PROVE_PART=1 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage7_x2: read_slang --single-unit -D PROVE_STAGE=7 -D PROVE_PART=2 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage7_x3: read_slang --single-unit -D PROVE_STAGE=7 -D PROVE_PART=3 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage7_x4: read_slang --single-unit -D PROVE_STAGE=7 -D PROVE_PART=4 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage7_x5: read_slang --single-unit -D PROVE_STAGE=7 -D PROVE_PART=5 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage8: read_slang --single-unit -D PROVE_STAGE=8 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
stage9: read_slang --single-unit -D PROVE_STAGE=9 dwd_focus_convert.v dwd_focus_convert_previous.v convert_formal.sv --top convert_formal
prep -top convert_formal
flatten
opt -full
setundef -anyseq

[files]
rtl/dwd_focus_convert.v
dv/formal/convert/dwd_focus_convert_previous.v
dv/formal/convert/convert_formal.sv
