// Rigid-body attitude plant: quaternion kinematics and Euler's equations, fixed step
module dor_plant;

  // Principal inertia in kg m^2
  real inertia[3] = '{0.02, 0.025, 0.03};

  // Attitude (scalar first) and body rate in rad/s
  real q[4] = '{1.0, 0.0, 0.0, 0.0};
  real omega[3] = '{0.0, 0.0, 0.0};
  real time_s;
  int unsigned steps;

  function automatic void reset_state(real q0[4], real w0[3]);
    q = q0;
    omega = w0;
    time_s = 0.0;
    steps = 0;
  endfunction

  // One explicit step with body torque in N m; the quaternion is renormalised every step
  function automatic void step(real dt, real torque[3]);
    real rate_dot[3];
    real q_dot[4];
    real norm;
    real h[3];
    for (int a = 0; a < 3; a++) h[a] = inertia[a] * omega[a];
    rate_dot[0] = (torque[0] - (omega[1] * h[2] - omega[2] * h[1])) / inertia[0];
    rate_dot[1] = (torque[1] - (omega[2] * h[0] - omega[0] * h[2])) / inertia[1];
    rate_dot[2] = (torque[2] - (omega[0] * h[1] - omega[1] * h[0])) / inertia[2];
    q_dot[0] = -0.5 * (q[1] * omega[0] + q[2] * omega[1] + q[3] * omega[2]);
    q_dot[1] = 0.5 * (q[0] * omega[0] + q[2] * omega[2] - q[3] * omega[1]);
    q_dot[2] = 0.5 * (q[0] * omega[1] + q[3] * omega[0] - q[1] * omega[2]);
    q_dot[3] = 0.5 * (q[0] * omega[2] + q[1] * omega[1] - q[2] * omega[0]);
    for (int i = 0; i < 4; i++) q[i] += q_dot[i] * dt;
    for (int a = 0; a < 3; a++) omega[a] += rate_dot[a] * dt;
    norm = $sqrt(q[0] * q[0] + q[1] * q[1] + q[2] * q[2] + q[3] * q[3]);
    for (int i = 0; i < 4; i++) q[i] /= norm;
    time_s += dt;
    steps++;
  endfunction

  // Rotation angle in degrees between the attitude and a target
  function automatic real angle_to(real target[4]);
    real dot = q[0] * target[0] + q[1] * target[1] + q[2] * target[2] + q[3] * target[3];
    if (dot < 0.0) dot = -dot;
    if (dot > 1.0) dot = 1.0;
    return 2.0 * $acos(dot) * 180.0 / 3.14159265358979;
  endfunction

endmodule
