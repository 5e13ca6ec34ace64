-f ${HN_ROOT}/rtl/hn.f
+incdir+${HN_ROOT}/dv/unit
${HN_ROOT}/dv/unit/msix/tb_msix.sv
