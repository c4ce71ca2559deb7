// Monitoring copy tests
