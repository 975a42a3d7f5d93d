[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 1200
cover: mode cover
cover: depth 20
cover: timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -f rtl/ils_vdsp.f rtl/ils_issue_checker.sv ils_issue_formal.sv --top ils_issue_formal
prep -top ils_issue_formal

[files]
rtl rtl
ils_issue_formal.sv dv/formal/issue/ils_issue_formal.sv
