// Buffer pool checker bound into the design

bind ctr_bufpool ctr_bufpool_props u_props (.*);
