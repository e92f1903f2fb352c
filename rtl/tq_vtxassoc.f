tq_vtxassoc.v
