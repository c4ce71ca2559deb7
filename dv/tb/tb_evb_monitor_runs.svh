// Monitoring copy test processes
