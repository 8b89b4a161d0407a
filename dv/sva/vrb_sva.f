+incdir+dv/sva
