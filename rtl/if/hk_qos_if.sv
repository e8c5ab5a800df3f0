// ============================================================================
// hk_qos_if.sv  QoS map, tracker partition and its counts
// ============================================================================

// Registers (maint): map gives each QoS value its class, reserve and limit
// the partition of the general trackers, mem_qos the memory QoS value of
// recalls and walks. Counts (trackers): held is the registered held count of
// each class; retry_valid pulses once for each Retry sent, with its class.
interface hk_qos_if;
  import hk_pkg::*;

  qos_map_t map;
  trk_cnt_t reserve     [NUM_CLS];
  trk_cnt_t limit       [NUM_CLS];
  qos_t     mem_qos;
  trk_cnt_t held        [NUM_CLS];
  logic     retry_valid;
  cls_t     retry_cls;

  modport maint(
      output map,
      output reserve,
      output limit,
      output mem_qos,
      input held,
      input retry_valid,
      input retry_cls
  );
  modport trk(
      input map,
      input reserve,
      input limit,
      input mem_qos,
      output held,
      output retry_valid,
      output retry_cls
  );
  modport map_rd(input map);
  modport mon(
      input map,
      input reserve,
      input limit,
      input mem_qos,
      input held,
      input retry_valid,
      input retry_cls
  );
endinterface
