// INTERACTION AREAS OF A JOB
class vd_inter_area;
  static function bit active(vd_job job);
    return job.control[JC_INTERACT] && job.features >= 1 && job.features < MAX_INTER_ROWS &&
        job.r0() >= 1 && job.r0() <= 8 && !job.inter_bad();
  endfunction

  static function longint unsigned output_size(vd_job job);
    if (!active(job)) return 0;
    return longint'(job.samples) * job.inter_shape().sample_bytes();
  endfunction

  static function longint unsigned dense_size(vd_job job);
    if (!active(job)) return 0;
    return longint'(job.samples) * 64 * job.r0();
  endfunction

  static function longint unsigned weight_size(vd_job job);
    if (!active(job) || !job.control[JC_PROJECT]) return 0;
    return job.inter_shape().weight_bytes();
  endfunction

  static function bit in_area(longint unsigned lo, longint unsigned hi, longint unsigned address,
                              longint unsigned size);
    return size != 0 && lo < address + size && hi > address;
  endfunction

  static function bit in_dense(vd_job job, longint unsigned lo, longint unsigned hi);
    return in_area(lo, hi, job.dense_addr, dense_size(job));
  endfunction

  static function bit in_weights(vd_job job, longint unsigned lo, longint unsigned hi);
    return in_area(lo, hi, job.proj_addr, weight_size(job));
  endfunction

  static function bit in_output(vd_job job, longint unsigned lo, longint unsigned hi);
    return in_area(lo, hi, job.inter_addr, output_size(job));
  endfunction
endclass
