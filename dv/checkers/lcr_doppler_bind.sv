// Attach the Doppler checker and the queue properties to every lcr_doppler. Both take
// the unit's ports under their own names.

bind lcr_doppler lcr_doppler_checker u_doppler_checker (.*);

bind lcr_doppler lcr_doppler_props u_doppler_props (.*);
